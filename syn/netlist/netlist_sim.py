#!/usr/bin/env python3
"""Top-level test on the synthesized netlist."""

import argparse
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from common.sim import TestError, read_filelist, run  # noqa: E402

CELL_LIBRARIES = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
]
MACRO_MODELS = ROOT / "syn" / "pnr" / "sim" / "fake_macros.v"

# Verilator options of every block, the same as those of the top-level build
BLOCK_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique",
              "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"]
BLOCK_CXX_OPT = "-O1"

# Compile each block in several units, which keeps each compiler small
# One unit of the 333,000 cells of sdf_align needed 2.9 GB and 12 minutes.
BLOCK_GROUPS = 16


class Failure(Exception):
    pass


def log(message):
    print(f"netlist-sim: {message}", flush=True)


def read_hierarchy(synth, top):
    modules, children = [], {}
    for line in (synth / "hierarchy.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "module":
            modules.append(fields[1])
        elif fields and fields[0] == "child":
            children.setdefault(fields[1], []).append(fields[2])
    if top not in modules:
        raise Failure(f"{top} is not in {synth}/hierarchy.txt, run the synthesis of {top} first")
    return modules, children


def bottom_up(top, children):
    """Every module below top, each after all of its children."""
    order = []

    def visit(name):
        for child in children.get(name, []):
            visit(child)
        if name not in order:
            order.append(name)

    visit(top)
    return order


def digest(paths, options):
    hasher = hashlib.sha256()
    for path in paths:
        hasher.update(Path(path).read_bytes() + b"\0")
    hasher.update(" ".join(options).encode())
    return hasher.hexdigest()


def cap_memory(limit_gb):
    """Limit the address space of a child process and its own children."""
    def apply():
        limit = int(limit_gb * (1 << 30))
        resource.setrlimit(resource.RLIMIT_AS, (limit, limit))
    return apply


def run_capped(command, log_path, cwd, limit_gb):
    """Run a command under the memory limit and return its exit code, seconds and peak resident GB."""
    began = time.monotonic()
    with open(log_path, "a") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT, cwd=cwd,
                                   preexec_fn=cap_memory(limit_gb))
        _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status), time.monotonic() - began, usage.ru_maxrss / (1 << 20)


def build_block(name, sources, children, out, limit_gb, jobs):
    """Verilate one module alone as a library with a wrapper, as --hierarchical builds a block.

    Verilator's own --hierarchical reads and links the whole netlist before it
    splits it, which needed more than 10 GB. Each block here reads only its own
    netlist and its children's wrappers.
    """
    work = out / "blocks" / name
    wrapper = work / f"{name}.sv"
    library = work / f"lib{name}.a"
    key = digest([*sources, *[out / "blocks" / child / "build.key" for child in children]],
                 [*BLOCK_ARGS, BLOCK_CXX_OPT])
    key_file = work / "build.key"
    if key_file.exists() and key_file.read_text() == key and wrapper.exists() and library.exists():
        log(f"{name}: block already built")
        return 0.0
    key_file.unlink(missing_ok=True)
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    build_log = work / "build.log"

    # Verilate with the children's wrappers, whose libraries are linked only at the top
    wrappers = [str(out / "blocks" / child / f"{child}.sv") for child in dict.fromkeys(children)]
    command = ["verilator", "--cc", "--lib-create", name, "--top-module", name, "-Mdir", str(work),
               "--output-groups", str(BLOCK_GROUPS), *BLOCK_ARGS, *map(str, sources), *wrappers]
    status, verilate_seconds, verilate_peak = run_capped(command, build_log, work, limit_gb)
    if status != 0:
        raise Failure(f"{name}: Verilator exited with {status} after {verilate_seconds:.0f} s "
                      f"at {verilate_peak:.1f} GB, see {build_log}")

    # Give the wrapper's ports their netlist names again, outside the DPI imports
    # Verilator prefixes a name it reserves (reference) with __SYM__ in the wrapper, whose port
    # then no longer connects by name. The DPI calls take the ports by position.
    parts = re.split(r'(import "DPI-C".*?\);)', wrapper.read_text(), flags=re.DOTALL)
    wrapper.write_text("".join(part if index % 2 else part.replace("__SYM__", "")
                               for index, part in enumerate(parts)))

    # Compile in a separate step, so that Verilator's memory is free again
    command = ["make", "-f", f"V{name}.mk", "-j", str(jobs), f"lib{name}.a",
               f"OPT_FAST={BLOCK_CXX_OPT}", "OPT_SLOW=-O0"]
    if shutil.which("ccache"):
        command.append("OBJCACHE=ccache")
    status, compile_seconds, compile_peak = run_capped(command, build_log, work, limit_gb)
    if status != 0:
        raise Failure(f"{name}: the C++ compile exited with {status} after {compile_seconds:.0f} s "
                      f"at {compile_peak:.1f} GB, see {build_log}")
    key_file.write_text(key)
    log(f"{name}: verilated in {verilate_seconds:.0f} s at {verilate_peak:.1f} GB, "
        f"compiled in {compile_seconds:.0f} s at {compile_peak:.1f} GB")
    return max(verilate_peak, compile_peak)


def merge_cells(name, netlist, children, synth, cells, out):
    """Merge the cell models into one module netlist in Yosys."""
    merged = out / "inlined" / f"{name}.v"
    merged.parent.mkdir(exist_ok=True)
    newest = max(netlist.stat().st_mtime, cells.stat().st_mtime,
                 (ROOT / "syn" / "netlist" / "inline_cells.tcl").stat().st_mtime)
    if merged.exists() and merged.stat().st_mtime > newest:
        log(f"{name}: cell models already merged")
        return merged
    partial = merged.with_suffix(".partial")
    stubs = " ".join(str(synth / "modules" / child / "stub.il") for child in children)
    inline_env = dict(os.environ, INLINE_MODULE=name, INLINE_NETLIST=str(netlist), INLINE_STUBS=stubs,
                      INLINE_OUTPUT=str(partial), CELL_MODELS=str(cells), MACRO_MODELS=str(MACRO_MODELS))
    began = time.monotonic()
    with open(out / "inlined" / f"{name}.log", "w") as inline_log:
        status = subprocess.run(["yosys", "-q", "-c", str(ROOT / "syn" / "netlist" / "inline_cells.tcl")],
                                env=inline_env, stdout=inline_log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        raise Failure(f"Yosys could not merge the cell models into {name}, see {out}/inlined/{name}.log")
    os.replace(partial, merged)
    log(f"{name}: cell models merged in {time.monotonic() - began:.0f} s")
    return merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--synth", type=Path, required=True, help="synth.py output folder")
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--test-dir", type=Path, default=ROOT / "dv" / "tests" / "top_bittrue")
    parser.add_argument("--test-module", default="bittrue_tests")
    parser.add_argument("--tests", default="dpd_path")
    parser.add_argument("--memory", type=float, default=8.0, help="address space limit of every build, in GB")
    parser.add_argument("--build-jobs", type=int, default=1, help="C++ compile jobs of each block")
    parser.add_argument("--inline", action="store_true", help="merge the cell models into each netlist in Yosys first")
    parser.add_argument("--netlist-modules", default="",
                        help="kept modules to take as netlists, each with everything below it, in the RTL of the "
                             "top (the whole top's netlist when empty)")
    args = parser.parse_args()

    synth = args.synth.resolve()
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    platform = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lib" / "NLDM"
    if not os.environ.get("FLOW_HOME") or not platform.is_dir():
        raise Failure(f"no ASAP7 platform at {platform} (set FLOW_HOME)")

    # Generate the cell models from the Liberty files
    cells = out / "cells.v"
    command = [sys.executable, str(ROOT / "syn" / "netlist" / "cell_models.py"), "--out", str(cells)]
    libraries = [str(platform / name) for name in CELL_LIBRARIES]
    subprocess.run(command + libraries, check=True)

    # Prove the models equal to the cells as Yosys reads them from the same files
    log(f"checking the cell models against Yosys' reading of the Liberty files, log in {out}/check_cells.log")
    check_env = dict(os.environ, CELL_MODELS=str(cells), CELL_LIBRARIES=" ".join(libraries))
    with open(out / "check_cells.log", "w") as check_log:
        status = subprocess.run(["yosys", "-q", "-c", str(ROOT / "syn" / "netlist" / "check_cells.tcl")],
                                env=check_env, stdout=check_log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        raise Failure(f"a cell model differs from its Liberty cell, see {out}/check_cells.log")
    log("every cell model equals its Liberty cell")

    # Choose the modules to take as netlists, each with its kept children
    modules, children = read_hierarchy(synth, args.top)
    chosen = args.netlist_modules.split()
    rtl_files = read_filelist("rtl/sdf.f") + [ROOT / "syn" / "pnr" / "sdf_pnr_pkg.sv", ROOT / "syn" / f"{args.top}.sv"]
    for name in chosen:
        if name not in modules or name == args.top:
            raise Failure(f"{name} is not a kept module below {args.top}")
        if not any(path.stem == name for path in rtl_files):
            raise Failure(f"{name} is a variant with no RTL module of its own, so only its parent can be replaced")
    order = bottom_up(args.top, children)
    if chosen:
        needed = set()
        for name in chosen:
            needed.update(bottom_up(name, children))
        order = [name for name in order if name in needed]
    else:
        chosen = children.get(args.top, [])

    # Collect the netlist of every module taken
    netlists = {}
    for name in order:
        netlist = synth / "modules" / name / "netlist.v"
        if not netlist.exists() or not (synth / "modules" / name / "synth.key").exists():
            raise Failure(f"no finished netlist of {name} in {synth}")
        netlists[name] = netlist
    cell_count = 0
    for netlist in netlists.values():
        cell_count += sum(1 for line in netlist.open() if "_ASAP7_75t_R " in line)
    log(f"{len(netlists)} module netlists, {cell_count:,} cell instances before expansion")

    # Give each module its netlist with the cell models, or the merged netlist
    sources = {}
    for name in order:
        if args.inline:
            sources[name] = [merge_cells(name, netlists[name], children.get(name, []), synth, cells, out),
                             MACRO_MODELS]
        else:
            sources[name] = [cells, MACRO_MODELS, netlists[name]]

    # Build every module below the top as a block of its own, children first
    blocks = [name for name in order if name != args.top]
    log(f"building {len(blocks)} blocks one at a time, each limited to {args.memory:g} GB")
    began = time.monotonic()
    peak = 0.0
    for name in blocks:
        peak = max(peak, build_block(name, sources[name], children.get(name, []), out, args.memory,
                                     args.build_jobs))
    log(f"{len(blocks)} blocks ready after {time.monotonic() - began:.0f} s, peak {peak:.1f} GB")

    # Take the top as its netlist, or as RTL without the replaced modules, whose parameters then go unused
    wrappers = [out / "blocks" / name / f"{name}.sv" for name in dict.fromkeys(chosen)]
    if args.top in order:
        top_sources = [*sources[args.top], *wrappers]
        extra_args = []
        label = f"the netlist of {args.top}"
    else:
        top_sources = [path for path in rtl_files if path.stem not in chosen] + wrappers
        extra_args = ["-Wno-PINNOTFOUND"]
        label = f"{args.top} with the netlists of {', '.join(chosen)}"

    # Link the libraries of the parents ahead of those of their children
    extra_args += [str(out / "blocks" / name / f"lib{name}.a") for name in reversed(blocks)]

    # Limit this process too, so that the top-level build and the simulation inherit the cap
    cap_memory(args.memory)()
    tests = args.tests.split()
    log(f"running {args.test_module} {', '.join(tests)} on {label}")
    start = time.monotonic()
    try:
        run(args.top, args.test_module, args.test_dir.resolve(), filelists=(), extra_sources=top_sources,
            build_name="netlist", testcase=tests, hierarchy=False, cover=False, extra_args=extra_args)
    except (AssertionError, TestError, RuntimeError) as error:
        raise Failure(f"{', '.join(tests)} failed after {time.monotonic() - start:.0f} s, {error}") from None
    peak = max(peak, resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / (1 << 20))
    log(f"passed {', '.join(tests)} on {label} after {time.monotonic() - start:.0f} s, "
        f"largest process {peak:.1f} GB")

if __name__ == "__main__":
    try:
        main()
    except Failure as error:
        log(f"FAILED, {error}")
        sys.exit(1)
