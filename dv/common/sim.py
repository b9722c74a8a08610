"""Build and run a cocotb test on Verilator."""

import os
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
JOBS = os.environ.get("SDF_SIM_JOBS", "2")


def read_filelist(name):
    """Expand a .f list (paths relative to the repository root) into source paths."""
    sources = []
    for line in (ROOT / name).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip())
        else:
            sources.append(ROOT / line)
    return sources


def run(toplevel, test_module, test_dir, filelists=("rtl/sdf.f",), extra_sources=(),
        build_name=None, parameters=None, testcase=None, seed=1, defines=None,
        extra_args=()):
    """Compile with assertions on and random initial state, run, and fail on any failed test."""
    sources = []
    for filelist in filelists:
        sources += read_filelist(filelist)
    sources += [Path(source) for source in extra_sources]
    build_dir = ROOT / "build" / "sim" / (build_name or toplevel)
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        parameters=parameters or {},
        defines=defines or {},
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "-O2",
            "--build-jobs", JOBS,
            *extra_args,
        ],
        always=False,
    )
    print(f"running {test_module} on {toplevel}, seed {seed}", flush=True)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        test_dir=test_dir,
        build_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_dir),
                                                  os.environ.get("PYTHONPATH", "")])},
    )
    tree = ET.parse(results)
    failures = [case.get("name") for case in tree.iter("testcase")
                if case.find("failure") is not None or case.find("error") is not None]
    total = len(list(tree.iter("testcase")))
    assert total > 0, f"{test_module}: no test ran"
    assert not failures, f"{test_module}: failed {failures}"
