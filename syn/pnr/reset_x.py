#!/usr/bin/env python3
"""Simulate a layout job's netlist from X through reset and check its outputs."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PNR = ROOT / "syn" / "pnr"
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;")
RESET_CLOCKS = 200
RUN_CLOCKS = 100


class Failure(Exception):
    pass


def log(message):
    print(f"reset_x: {message}", flush=True)


def read_ports(netlist, top):
    text = netlist.read_text()
    start = re.search(rf"^module {re.escape(top)}\b", text, re.MULTILINE)
    if not start:
        raise Failure(f"no module {top} in {netlist}")
    end = text.index("endmodule", start.start())
    ports = []
    for line in text[start.start():end].splitlines():
        match = PORT.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            width = 1 if msb is None else abs(int(msb) - int(lsb)) + 1
            ports.append((direction, name, width))
    if not ports:
        raise Failure(f"no ports found in {top}")
    return ports


def read_data_bits(job):
    data = {}
    for line in (PNR / "reset_x_data.tsv").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, port, msb, lsb, _reason = line.split("\t")
        if name == job:
            data.setdefault(port, []).append((int(msb), int(lsb)))
    return data


def testbench(top, ports, data):
    names = {name for _, name, _ in ports}
    if "clk" not in names:
        raise Failure(f"{top} has no clk port")
    lines = ["`timescale 1ns / 1ps", "", "module reset_x_tb;", ""]

    # Declare the stimulus and the outputs
    for direction, name, width in ports:
        vector = "" if width == 1 else f"[{width - 1}:0] "
        if direction == "input":
            lines.append(f"  reg {vector}{name} = 0;")
        else:
            lines.append(f"  wire {vector}{name};")
    lines += ["  integer tb_unknown = 0;", ""]

    # Connect the netlist
    connections = ",\n".join(f"    .{name}({name})" for _, name, _ in ports)
    lines += [f"  {top} dut (", connections, "  );", "", "  always #1 clk = ~clk;", ""]

    # Report every output that holds an X or Z bit outside its data fields
    lines.append("  task tb_check(input [8*24-1:0] tb_when);")
    lines.append("    begin")
    for direction, name, width in ports:
        if direction == "output":
            mask = (1 << width) - 1
            for msb, lsb in data.pop(name, []):
                if msb >= width or lsb > msb:
                    raise Failure(f"data bits {msb}:{lsb} outside port {name}")
                mask &= ~(((1 << (msb - lsb + 1)) - 1) << lsb)
            if mask == 0:
                continue
            checked = name if mask == (1 << width) - 1 else f"({name} & {width}'h{mask:x})"
            lines.append(f"      if (^{checked} === 1'bx) begin")
            lines.append(f"        $display(\"reset_x: %0s: {name} = %b\", tb_when, {name});")
            lines.append("        tb_unknown = tb_unknown + 1;")
            lines.append("      end")
    if data:
        raise Failure(f"data bits listed for ports that {top} lacks: {' '.join(data)}")
    lines += ["    end", "  endtask", ""]

    # Hold reset with idle inputs, release it and check twice
    lines.append("  initial begin")
    lines.append(f"    repeat ({RESET_CLOCKS}) @(posedge clk);")
    if "rst_n" in names:
        lines.append("    @(negedge clk) rst_n = 1;")
    lines += ["    @(negedge clk);", "    tb_check(\"after release\");",
              f"    repeat ({RUN_CLOCKS}) @(negedge clk);", f"    tb_check(\"{RUN_CLOCKS} clocks later\");",
              "    if (tb_unknown == 0) $display(\"reset_x: PASS\");",
              "    else $display(\"reset_x: FAIL, %0d unknown outputs\", tb_unknown);",
              "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("job")
    parser.add_argument("--top", help="top module, the job's own by default")
    parser.add_argument("--netlist", type=Path, help="netlist, the job's routed one by default")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "flow" / "pnr")
    args = parser.parse_args()

    sys.path.insert(0, str(PNR))
    from run_job import read_jobs

    jobs = read_jobs()
    if args.job not in jobs and not (args.top and args.netlist):
        raise Failure(f"no job {args.job} in syn/pnr/jobs.tsv")
    top = args.top or jobs[args.job]["top"]
    netlist = args.netlist or args.out / args.job / "results" / "asap7" / args.job / "base" / "6_final.v"
    if not netlist.exists():
        raise Failure(f"no netlist {netlist}")
    flow_home = os.environ.get("FLOW_HOME")
    cells = Path(flow_home or "", "platforms", "asap7", "verilog", "stdcell")
    if not flow_home or not cells.is_dir():
        raise Failure("no ASAP7 cell models under FLOW_HOME")

    # Write the testbench
    work = (args.out / args.job / "reset_x").resolve()
    work.mkdir(parents=True, exist_ok=True)
    ports = read_ports(netlist, top)
    data = read_data_bits(args.job)
    if data:
        log(f"{args.job}: data fields not checked: {', '.join(data)} (syn/pnr/reset_x_data.tsv)")
    (work / "reset_x_tb.v").write_text(testbench(top, ports, dict(data)))
    log(f"{args.job}: {top}, {len(ports)} ports, netlist {netlist}")

    # Compile and run in Icarus
    models = sorted(str(path) for path in cells.glob("*RVT*.v")) + [str(cells / "empty.v")]
    blocks = []
    for block in jobs.get(args.job, {}).get("blocks", []):
        blocks.append(args.out / block / "results" / "asap7" / block / "base" / "6_final.v")
        if not blocks[-1].exists():
            raise Failure(f"no netlist of block {block}")
    command = ["iverilog", "-g2012", "-o", str(work / "reset_x.vvp"), "-s", "reset_x_tb",
               str(work / "reset_x_tb.v"), str(netlist), *map(str, blocks), str(PNR / "sim" / "fake_macros.v"),
               *models]
    compiled = subprocess.run(command, capture_output=True, text=True)
    (work / "compile.log").write_text(compiled.stdout + compiled.stderr)
    if compiled.returncode != 0:
        raise Failure(f"iverilog exited with {compiled.returncode}, see {work / 'compile.log'}")
    log(f"{args.job}: compiled, simulating {RESET_CLOCKS} clocks in reset and {RUN_CLOCKS} after")
    simulated = subprocess.run(["vvp", "-n", str(work / "reset_x.vvp")], capture_output=True, text=True,
                               cwd=work)
    (work / "sim.log").write_text(simulated.stdout + simulated.stderr)
    results = [line for line in simulated.stdout.splitlines() if line.startswith("reset_x: ")]
    for line in results[:40]:
        print(line, flush=True)
    if simulated.returncode != 0 or "reset_x: PASS" not in results:
        raise Failure(f"{args.job}: outputs unknown after reset or simulation failed, see {work / 'sim.log'}")
    log(f"{args.job}: passed")


if __name__ == "__main__":
    try:
        main()
    except Failure as error:
        log(f"FAILED, {error}")
        sys.exit(1)
