#!/usr/bin/env python3
"""Layout job netlist in lockstep with its RTL on the unit test."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from common.sim import TestError, read_filelist, run  # noqa: E402
from netlist_sim import CELL_LIBRARIES, MACRO_MODELS  # noqa: E402

# Unit test of each job whose wrapper is in syn/netlist/lockstep
JOBS = {
    "obs_sched": {
        "top": "sdf_obs_sched",
        "rtl": "rtl/engine/sdf_obs_sched.sv",
        "toplevel": "sdf_obs_sched_tb",
        "test_dir": "dv/tests/engine",
        "test_module": "test_obs_sched",
        "filelists": ("rtl/common.f",),
        "sources": ("dv/tests/engine/sdf_obs_sched_tb.sv",),
        "parameters": {"NUM_BRANCHES": 4},
        "tests": ["shares", "random_requests", "fast_decides", "reset_in_flight"],
        # Start the registers at zero
        "plusargs": ("+verilator+rand+reset+0",),
    },
    "dpd_term": {
        "top": "sdf_dpd_term",
        "rtl": "rtl/dpd/sdf_dpd_term.sv",
        "toplevel": "sdf_dpd_path_tb",
        "test_dir": "dv/tests/dpd",
        "test_module": "test_dpd_actuator",
        "filelists": ("rtl/common.f", "rtl/dpd.f"),
        "sources": ("dv/tests/dpd/sdf_dpd_path_tb.sv",),
        "parameters": {},
        "tests": None,
    },
    "power_protect": {
        "top": "sdf_power_protect",
        "rtl": "rtl/dpd/sdf_power_protect.sv",
        "toplevel": "sdf_dpd_path_tb",
        "test_dir": "dv/tests/dpd",
        "test_module": "test_dpd_protect",
        "filelists": ("rtl/common.f", "rtl/dpd.f"),
        "sources": ("dv/tests/dpd/sdf_dpd_path_tb.sv",),
        "parameters": {},
        "tests": None,
    },
}


def log(message):
    print(f"lockstep: {message}", flush=True)


def renamed(source, module, name, target):
    text, count = re.subn(rf"^(\s*module\s+){module}\b", rf"\g<1>{name}", source.read_text(), flags=re.MULTILINE)
    if count != 1:
        sys.exit(f"lockstep: FAILED, {source} defines {module} {count} times")
    target.write_text(text)
    return target


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("jobs", nargs="+", choices=sorted(JOBS))
    parser.add_argument("--pnr", type=Path, default=ROOT / "build" / "flow" / "pnr", help="layout results folder")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "flow" / "lockstep")
    args = parser.parse_args()

    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    flow_home = os.environ.get("FLOW_HOME", "")
    platform = Path(flow_home) / "platforms" / "asap7"
    if not flow_home or not platform.is_dir():
        sys.exit(f"lockstep: FAILED, no ASAP7 platform at {platform} (set FLOW_HOME)")

    # Generate the cell models, and take the physical cells from the platform
    cells = out / "cells.v"
    libraries = [str(platform / "lib" / "NLDM" / name) for name in CELL_LIBRARIES]
    subprocess.run([sys.executable, str(ROOT / "syn" / "netlist" / "cell_models.py"), "--out", str(cells),
                    *libraries], check=True)
    physical = platform / "verilog" / "stdcell" / "empty.v"

    failed = []
    for job in args.jobs:
        settings = JOBS[job]
        top = settings["top"]
        netlist = args.pnr / job / "results" / "asap7" / job / "base" / "6_final.v"
        if not netlist.exists():
            log(f"{job}: FAILED, no routed netlist {netlist}")
            failed.append(job)
            continue

        # Rename the RTL and the netlist so that the wrapper can take the module's own name
        work = out / job
        work.mkdir(exist_ok=True)
        rtl = renamed(ROOT / settings["rtl"], top, f"{top}__rtl", work / f"{top}__rtl.sv")
        gates = renamed(netlist, top, f"{top}__netlist", work / f"{top}__netlist.v")
        wrapper = ROOT / "syn" / "netlist" / "lockstep" / f"{top}.sv"
        log(f"{job}: {top} netlist {netlist} beside its RTL, {settings['test_module']} "
            f"{', '.join(settings['tests'] or ['every test'])}")

        # List the unit's sources with the renamed RTL in place of the module's own file
        sources = [path for filelist in settings["filelists"] for path in read_filelist(filelist)
                   if path != ROOT / settings["rtl"]]
        sources += [rtl, wrapper, gates, cells, physical, MACRO_MODELS]
        sources += [ROOT / source for source in settings["sources"]]

        start = time.monotonic()
        try:
            run(settings["toplevel"], settings["test_module"], ROOT / settings["test_dir"],
                filelists=(), extra_sources=sources,
                parameters=settings["parameters"], build_name=f"lockstep-{job}", testcase=settings["tests"],
                cover=False, plusargs=settings.get("plusargs", ()))
        except (AssertionError, TestError, RuntimeError) as error:
            log(f"{job}: FAILED after {time.monotonic() - start:.0f} s, {error}")
            failed.append(job)
            continue
        log(f"{job}: netlist and RTL agreed on every clock after reset, {time.monotonic() - start:.0f} s")

    if failed:
        sys.exit(f"lockstep: FAILED, {' '.join(failed)}")
    log(f"passed {' '.join(args.jobs)}")


if __name__ == "__main__":
    main()
