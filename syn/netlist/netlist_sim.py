#!/usr/bin/env python3
"""Top-level test on the synthesized netlist."""

import argparse
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from common.sim import TestError, run  # noqa: E402

CELL_LIBRARIES = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
]
MACRO_MODELS = ROOT / "syn" / "pnr" / "sim" / "fake_macros.v"


def log(message):
    print(f"netlist-sim: {message}", flush=True)


def read_modules(synth, top):
    modules = []
    for line in (synth / "hierarchy.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "module":
            modules.append(fields[1])
    if top not in modules:
        sys.exit(f"netlist-sim: FAILED, {top} is not in {synth}/hierarchy.txt, run the synthesis of {top} first")
    return modules


def read_children(synth):
    children = {}
    for line in (synth / "hierarchy.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "child":
            children.setdefault(fields[1], []).append(fields[2])
    return children


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--synth", type=Path, required=True, help="synth.py output folder")
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--test-dir", type=Path, default=ROOT / "dv" / "tests" / "top_bittrue")
    parser.add_argument("--test-module", default="bittrue_tests")
    parser.add_argument("--tests", default="dpd_path")
    parser.add_argument("--threads", type=int, default=2, help="Verilator runs for the blocks at a time")
    parser.add_argument("--inline", action="store_true", help="merge the cell models into each netlist in Yosys first")
    args = parser.parse_args()

    synth = args.synth.resolve()
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    platform = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lib" / "NLDM"
    if not os.environ.get("FLOW_HOME") or not platform.is_dir():
        sys.exit(f"netlist-sim: FAILED, no ASAP7 platform at {platform} (set FLOW_HOME)")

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
        sys.exit(f"netlist-sim: FAILED, a cell model differs from its Liberty cell, see {out}/check_cells.log")
    log("every cell model equals its Liberty cell")

    # Collect the netlist of every kept module
    modules = read_modules(synth, args.top)
    netlists = []
    for name in modules:
        netlist = synth / "modules" / name / "netlist.v"
        if not netlist.exists() or not (synth / "modules" / name / "synth.key").exists():
            sys.exit(f"netlist-sim: FAILED, no finished netlist of {name} in {synth}")
        netlists.append(netlist)
    cell_count = 0
    for netlist in netlists:
        cell_count += sum(1 for line in netlist.open() if "_ASAP7_75t_R " in line)
    log(f"{len(netlists)} module netlists under {args.top}, {cell_count:,} cell instances before expansion")

    # Merge the cell models into each module in Yosys, which leaves Verilator far fewer instances to expand
    sources = [cells, *netlists]
    if args.inline:
        children = read_children(synth)
        sources = []
        for name, netlist in zip(modules, netlists):
            merged = out / "inlined" / f"{name}.v"
            merged.parent.mkdir(exist_ok=True)
            newest = max(netlist.stat().st_mtime, cells.stat().st_mtime,
                         (ROOT / "syn" / "netlist" / "inline_cells.tcl").stat().st_mtime)
            sources.append(merged)
            if merged.exists() and merged.stat().st_mtime > newest:
                log(f"{name}: cell models already merged")
                continue
            partial = merged.with_suffix(".partial")
            stubs = " ".join(str(synth / "modules" / child / "stub.il") for child in children.get(name, []))
            inline_env = dict(os.environ, INLINE_MODULE=name, INLINE_NETLIST=str(netlist), INLINE_STUBS=stubs,
                              INLINE_OUTPUT=str(partial), CELL_MODELS=str(cells), MACRO_MODELS=str(MACRO_MODELS))
            began = time.monotonic()
            with open(out / "inlined" / f"{name}.log", "w") as inline_log:
                status = subprocess.run(["yosys", "-q", "-c", str(ROOT / "syn" / "netlist" / "inline_cells.tcl")],
                                        env=inline_env, stdout=inline_log, stderr=subprocess.STDOUT).returncode
            if status != 0:
                sys.exit(f"netlist-sim: FAILED, Yosys could not merge the cell models into {name}, "
                         f"see {out}/inlined/{name}.log")
            os.replace(partial, merged)
            log(f"{name}: cell models merged in {time.monotonic() - began:.0f} s")

    # Verilate every kept module below the top once, as a hierarchical block
    control = out / "hier_blocks.vlt"
    control.write_text("`verilator_config\n" + "".join(
        f'hier_block -module "{name}"\n' for name in modules if name != args.top))

    tests = args.tests.split()
    log(f"running {args.test_module} {', '.join(tests)} on the netlist of {args.top}")
    start = time.monotonic()
    try:
        run(args.top, args.test_module, args.test_dir.resolve(), filelists=(),
            extra_sources=[control, MACRO_MODELS, *sources], build_name="netlist",
            testcase=tests, hierarchy=False, cover=False,
            extra_args=["--hierarchical", "--hierarchical-threads", str(args.threads)])
    except (AssertionError, TestError, RuntimeError) as error:
        log(f"FAILED after {time.monotonic() - start:.0f} s, {error}")
        sys.exit(1)
    log(f"passed {', '.join(tests)} on the netlist after {time.monotonic() - start:.0f} s")


if __name__ == "__main__":
    main()
