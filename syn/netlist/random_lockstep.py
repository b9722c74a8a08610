#!/usr/bin/env python3
"""Generic netlists of single modules in lockstep with their RTL on random inputs or a unit test."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from common.sim import TestError, read_filelist, run  # noqa: E402

TABLE = ROOT / "syn" / "netlist" / "random_lockstep.tsv"

# One-bit inputs of these names are asserted about once in RARE_RATE clocks
RARE = re.compile(r"(clear|flush|abort|reset|restart|swap|sync|rollback)", re.IGNORECASE)
RARE_RATE = 512

# Inputs of these names take a new value about once in SLOW_RATE clocks
SLOW = re.compile(r"(cfg|config|mode|enable|threshold|limit|length|count|select|shift|coef|table)",
                  re.IGNORECASE)
SLOW_RATE = 1024

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;", re.MULTILINE)


def log(message):
    print(f"random-lockstep: {message}", flush=True)


def synthesize(top, sources, parameters, work):
    """Read the module with read_slang, map it to generic cells without ASAP7 and write it flat."""
    script = work / "netlist.ys"
    overrides = " ".join(f"-G {name}={value}" for name, value in parameters.items())
    script.write_text("\n".join([
        f"read_slang {' '.join(str(source) for source in sources)} --top {top} {overrides}",
        f"hierarchy -check -top {top}",
        "proc",
        "flatten",
        "opt_clean",
        "opt",
        "bwmuxmap",
        "demuxmap",
        f"rename {top} {top}__netlist",
        f"write_verilog -noattr {work / 'netlist.v'}",
        "",
    ]))
    with open(work / "yosys.log", "w") as output:
        status = subprocess.run(["yosys", "-q", "-s", str(script)], stdout=output, stderr=subprocess.STDOUT,
                                env=dict(os.environ, TMPDIR="/tmp")).returncode
    return work / "netlist.v" if status == 0 else None


def read_ports(netlist, top):
    text = netlist.read_text()
    start = text.index(f"module {top}__netlist")
    body = text[start:text.index("endmodule", start)]
    names = [name.strip().lstrip("\\") for name in body[body.index("(") + 1:body.index(");")].split(",")]
    ports = []
    for direction, left, right, name in PORT.findall(body):
        if name in names:
            ports.append((direction, name, abs(int(left) - int(right)) + 1 if left else 1))
            names.remove(name)
    return ports


def random_value(width):
    words = (width + 31) // 32
    return f"{width}'({{{', '.join(['$urandom()'] * words)}}})"


def bench(top, ports, parameters, clocks, clock, reset, seed):
    """Drive the RTL and the netlist with the same inputs and compare every output on every clock."""
    names = [name for _, name, _ in ports]
    inputs = [(name, width) for direction, name, width in ports if direction == "input" and name not in (clock, reset)]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    lines = ["module random_lockstep_tb;", f"  logic {clock} = 1'b0;", f"  logic {reset} = 1'b0;",
             "  int unsigned errors = 0;", "  bit first = 1'b1;", "  int unsigned clocks = 0;"]
    for name, width in inputs:
        lines.append(f"  logic [{width - 1}:0] in_{name} = '0;")
    for name, width in outputs:
        lines += [f"  logic [{width - 1}:0] rtl_{name};", f"  logic [{width - 1}:0] net_{name};",
                  f"  logic [{width - 1}:0] last_{name} = '0;", f"  int unsigned errors_{name} = 0;",
                  f"  int unsigned changes_{name} = 0;"]

    # Instantiate the RTL and the netlist
    override = ", ".join(f".{name}({value})" for name, value in parameters.items())
    for instance, module, prefix in (("u_rtl", top, "rtl_"), ("u_netlist", f"{top}__netlist", "net_")):
        connections = [f".{port}({port})" for port in (clock, reset) if port in names]
        connections += [f".{name}(in_{name})" for name, _ in inputs]
        connections += [f".{name}({prefix}{name})" for name, _ in outputs]
        settings = f" #({override})" if override and instance == "u_rtl" else ""
        lines.append(f"  {module}{settings} {instance} (" + ", ".join(connections) + ");")

    # Compare on the falling edge, then drive the next inputs
    lines += [f"  always #5 {clock} = ~{clock};", "  initial begin", f"    void'($urandom({seed}));",
              f"    repeat (4) @(negedge {clock});", f"    {reset} = 1'b1;",
              f"    repeat ({clocks}) begin", f"      @(negedge {clock});", "      clocks++;"]
    for name, _ in outputs:
        lines += [f"      if (rtl_{name} !== net_{name}) begin", f"        errors_{name}++;", "        errors++;",
                  "        if (errors <= 10)",
                  f"          $display(\"random-lockstep: clock %0d {name} RTL %h netlist %h\", clocks, "
                  f"rtl_{name}, net_{name});", "      end"]
    for name, _ in outputs:
        lines += [f"      if (rtl_{name} != last_{name}) changes_{name}++;", f"      last_{name} = rtl_{name};"]
    lines += ["      if (errors != 0 && first) begin", "        first = 1'b0;"]
    for name, _ in inputs:
        lines.append(f"        $display(\"random-lockstep: input {name} before clock %0d %h\", clocks, in_{name});")
    lines.append("      end")
    for name, width in inputs:
        if width == 1 and RARE.search(name):
            lines.append(f"      in_{name} = ($urandom() % {RARE_RATE}) == 0;")
        elif SLOW.search(name):
            lines.append(f"      if (($urandom() % {SLOW_RATE}) == 0) in_{name} = {random_value(width)};")
        else:
            lines.append(f"      in_{name} = {random_value(width)};")
    lines += ["    end"]
    for name, _ in outputs:
        lines.append(f"    if (errors_{name} != 0) $display(\"random-lockstep: {name} differs on %0d clocks\", "
                     f"errors_{name});")
    counts = " ".join(f"{name}=%0d" for name, _ in outputs)
    lines.append(f"    $display(\"random-lockstep: output changes {counts}\", "
                 f"{', '.join(f'changes_{name}' for name, _ in outputs)});")
    lines += ["    if (errors == 0) $display(\"random-lockstep: PASSED, %0d clocks\", clocks);",
              "    else $display(\"random-lockstep: FAILED, %0d differences in %0d clocks\", errors, clocks);",
              "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines)


def parameter_header(text, top):
    """Return the parameter port list of a module and the names of its overridable parameters."""
    match = re.search(rf"^\s*module\s+{top}\s*#\s*\(", text, re.MULTILINE)
    if not match:
        return "", []
    depth, end = 1, match.end()
    while depth:
        depth += {"(": 1, ")": -1}.get(text[end], 0)
        end += 1
    header = text[match.end():end - 1]
    items, depth, item = [], 0, ""
    for char in header:
        depth += {"(": 1, ")": -1, "{": 1, "}": -1, "[": 1, "]": -1}.get(char, 0)
        if char == "," and depth == 0:
            items.append(item)
            item = ""
        else:
            item += char
    items.append(item)
    names = []
    for item in items:
        item = re.sub(r"/\*.*?\*/|//[^\n]*", "", item, flags=re.DOTALL).strip()
        found = re.search(r"(\w+)\s*=", item)
        if found and not item.startswith("localparam"):
            names.append(found.group(1))
    return f" #({header})", names


def unit_test(name, top, settings, netlist, ports, sources, work):
    """Run a unit test with the module replaced by its RTL and netlist side by side.

    Both copies start from zero and read X as zero, because registers outside
    reset and don't-care values would otherwise take different random values.
    """
    test_dir, test_module, toplevel, bench_source, *cases = settings.test.split(":")
    rtl = next(source for source in sources
               if re.search(rf"^\s*module\s+{top}\b", Path(source).read_text(), re.MULTILINE))
    text = Path(rtl).read_text()
    renamed = work / f"{top}__rtl.sv"
    renamed.write_text(re.sub(rf"^(\s*module\s+){top}\b", rf"\g<1>{top}__rtl", text, count=1, flags=re.MULTILINE))
    header, parameters = parameter_header(text, top)

    # Write the wrapper that takes the module's own name
    outputs = [(port, width) for direction, port, width in ports if direction == "output"]
    lines = ["/* verilator lint_off UNUSEDPARAM */", f"module {top}{header} ("]
    lines.append(",\n".join(f"    {direction} logic [{width - 1}:0] {port}" for direction, port, width in ports))
    lines += [");", "  logic reset_seen = 1'b0;"]
    lines += [f"  logic [{width - 1}:0] netlist_{port};" for port, width in outputs]
    override = ", ".join(f".{parameter}({parameter})" for parameter in parameters)
    connections = ", ".join(f".{port}({port})" for _, port, _ in ports)
    # Tests of the module alone reach its internals through u_dut
    instance = "u_dut" if toplevel == top else "u_rtl"
    lines.append(f"  {top}__rtl{f' #({override})' if override else ''} {instance} ({connections});")
    connections = ", ".join(f".{port}({'netlist_' if direction == 'output' else ''}{port})"
                            for direction, port, _ in ports)
    lines.append(f"  {top}__netlist u_netlist ({connections});")
    for port, _ in outputs:
        lines += [f"  always @(posedge {settings.clock}) begin",
                  f"    if (!{settings.reset}) reset_seen <= 1'b1;",
                  f"    else if (reset_seen && netlist_{port} !== {port})",
                  f"      $error(\"random-lockstep: {top} {port} netlist %h, RTL %h\", netlist_{port}, {port});",
                  "  end"]
    lines += ["endmodule", ""]
    wrapper = work / f"{top}__wrapper.sv"
    wrapper.write_text("\n".join(lines))

    log(f"{name}: {test_module} on {toplevel} with {top} as netlist beside RTL")
    others = [source for source in sources if Path(source) != Path(rtl)]
    try:
        run(toplevel, test_module, ROOT / test_dir, filelists=(),
            extra_sources=[*others, renamed, wrapper, netlist, *([ROOT / bench_source] if bench_source != "-" else [])],
            build_name=f"random-lockstep-{name}", testcase=cases or None, cover=False,
            extra_args=("--x-assign", "0"), plusargs=("+verilator+rand+reset+0",))
    except (AssertionError, TestError, RuntimeError) as error:
        return f"{name}: FAILED, {error}"
    log(f"{name}: {test_module} passed with netlist and RTL in agreement")
    return None


def check(name, top, options, args):
    """Run one check and return its failure, or None."""
    parser = argparse.ArgumentParser(prog=name)
    parser.add_argument("--filelist", action="append", default=[])
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--test", help="test_dir:test_module:toplevel:bench[:case...] instead of random inputs")
    settings = parser.parse_args(options)

    start = time.monotonic()
    parameters = dict(item.split("=", 1) for item in settings.param)
    work = (args.out / name).resolve()
    work.mkdir(parents=True, exist_ok=True)
    sources = [path for filelist in (settings.filelist or ["rtl/sdf.f"]) for path in read_filelist(filelist)]
    sources += [ROOT / source for source in settings.source]

    # Map to generic cells
    log(f"{name}: read_slang, proc, flatten and opt of {top} to {work}/netlist.v")
    netlist = synthesize(top, sources, parameters, work)
    if netlist is None:
        return f"{name}: FAILED, Yosys, see {work}/yosys.log"
    ports = read_ports(netlist, top)
    if settings.test:
        return unit_test(name, top, settings, netlist, ports, sources, work)

    # Build both copies into one bench
    (work / "bench.sv").write_text(bench(top, ports, parameters, args.clocks, settings.clock, settings.reset,
                                         args.seed))
    log(f"{name}: building the RTL and the netlist in Verilator")
    build = ["verilator", "--binary", "--timing", "--no-assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--x-assign", "0", "--x-initial", "0", "-O1", "-j", "2", "--top-module", "random_lockstep_tb",
             "-Mdir", str(work / "obj"), *[str(source) for source in sources], str(netlist), str(work / "bench.sv")]
    with open(work / "verilator.log", "w") as output:
        status = subprocess.run(build, stdout=output, stderr=subprocess.STDOUT, cwd=ROOT).returncode
    if status != 0:
        return f"{name}: FAILED, Verilator build, see {work}/verilator.log"

    # Run and read the verdict
    log(f"{name}: running {args.clocks} clocks after reset, seed {args.seed}")
    result = subprocess.run([str(work / "obj" / "Vrandom_lockstep_tb")], capture_output=True, text=True)
    (work / "run.log").write_text(result.stdout + result.stderr)
    for line in result.stdout.splitlines():
        if line.startswith("random-lockstep: ") and "PASSED" not in line and "output changes" not in line:
            log(f"{name}: {line.removeprefix('random-lockstep: ')}")
    if result.returncode != 0 or "random-lockstep: PASSED" not in result.stdout:
        return f"{name}: FAILED after {time.monotonic() - start:.0f} s, see {work}/run.log"
    still = [field.split("=")[0] for line in result.stdout.splitlines() if "output changes" in line
             for field in line.split()[3:] if field.endswith("=0")]
    log(f"{name}: netlist and RTL agreed on {args.clocks} clocks, {time.monotonic() - start:.0f} s"
        + (f", outputs never changed: {' '.join(still)}" if still else ""))
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("checks", nargs="*", help="checks of the table (default every one)")
    parser.add_argument("--clocks", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1, help="checks at once, each one Yosys then one Verilator")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "flow" / "random_lockstep")
    args = parser.parse_args()

    table = {}
    for line in TABLE.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, top, options = line.split("\t")
            table[name] = (top, shlex.split(options) if options != "-" else [])
    unknown = [name for name in args.checks if name not in table]
    if unknown:
        sys.exit(f"random-lockstep: FAILED, no check {' '.join(unknown)} in {TABLE}")
    names = args.checks or list(table)

    log(f"{len(names)} checks, {args.jobs} at a time")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        failures = [failure for failure in pool.map(lambda name: check(name, *table[name], args), names) if failure]
    for failure in failures:
        log(failure)
    if failures:
        sys.exit(f"random-lockstep: FAILED, {len(failures)} of {len(names)} checks")
    log(f"passed {len(names)} checks")


if __name__ == "__main__":
    main()
