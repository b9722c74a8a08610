"""Build and run a cocotb test on Verilator."""

import fcntl
import hashlib
import os
import xml.etree.ElementTree as ET
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
JOBS = os.environ.get("SDF_SIM_JOBS", "2")

# Limit the C++ compile jobs too, because parallel test workers each build
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(JOBS)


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
    """Compile with assertions on and random initial state, run, and fail on any failed test.

    Tests with the same top level, sources, parameters, defines and arguments
    share one build, whatever build_name they give, and a file lock keeps
    parallel workers from building the same folder at once.
    """
    sources = []
    for filelist in filelists:
        sources += read_filelist(filelist)
    sources += [Path(source) for source in extra_sources]
    build_args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-O2",
        *extra_args,
    ]
    key = repr((toplevel, [str(source) for source in sources], sorted((parameters or {}).items()),
                sorted((defines or {}).items()), build_args))
    digest = hashlib.sha1(key.encode()).hexdigest()[:12]
    build_dir = ROOT / "build" / "sim" / f"{toplevel}-{digest}"
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")

    # Build once per configuration
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        print(f"building {toplevel} in {build_dir.name} for {build_name or test_module}", flush=True)
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            parameters=parameters or {},
            defines=defines or {},
            build_args=[*build_args, "--build-jobs", JOBS],
            always=False,
        )
        fcntl.flock(lock, fcntl.LOCK_UN)

    print(f"running {test_module} on {toplevel}, seed {seed}", flush=True)
    results_dir = ROOT / "build" / "sim" / "results"
    results_dir.mkdir(parents=True, exist_ok=True)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        test_dir=test_dir,
        build_dir=build_dir,
        results_xml=str(results_dir / f"{test_module}-{toplevel}-{seed}-{os.getpid()}.xml"),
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
