"""Build and run a cocotb test on Verilator."""

import fcntl
import hashlib
import json
import os
import resource
import shutil
import time
import xml.etree.ElementTree as ET
from pathlib import Path

import cocotb_tools.runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[2]
JOBS = os.environ.get("SDF_SIM_JOBS", "2")

# Branch count of sdf_pkg::CFG_DEFAULT
DEFAULT_BRANCHES = 4

CRASHES = ROOT / "build" / "sim" / "crashes"
TIMES = ROOT / "build" / "sim" / "times.log"
FIGURES = ROOT / "build" / "sim" / "figures"

# Coverage data of the instrumented runs, one file per simulation
# make test sets SDF_COVERAGE, and make coverage merges what the runs wrote there.
COVERAGE = os.environ.get("SDF_COVERAGE", "")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
coverage_runs = 0

# Compile the generated C++ at -O1 instead of Verilator's -Os
# The four-branch top with coverage counters compiled in 421 processor seconds at -O1
# against 1,716 s at -Os, and a one-branch loop test ran 36 s against 38 s.
CXX_OPT = "-O1"

# Builds whose tests touch only the signals of the top module
# Making every internal signal visible to cocotb keeps Verilator from optimizing
# across the hierarchy, and the top level simulated at half the speed with it.
# A test that reads an internal signal of these builds passes hierarchy=True.
PORTS_ONLY = ("sdf_top", "sdf_tb_top")

# Unit benches and the internal signals their tests drive or read, as (module, signal)
# Only these and the bench's own signals are visible to cocotb. The CFR stage bench ran a
# slot test in 24 processor seconds this way against 40 s with every signal visible.
BENCH_SIGNALS = {
    "sdf_cfr_tb": (("sdf_cfr_peak_detect", "inject"), ("sdf_cfr_stage", "peak"), ("sdf_cfr_alloc", "grant"),
                   ("sdf_cfr_alloc", "grant_index")),
    "sdf_align_tb": (),
    "sdf_solver": (("sdf_solver_seq", "state"),),
    "sdf_solver_tb": (("sdf_solver_seq", "state"),),
    "sdf_basis_accum_tb": (),
    "sdf_basis_accum_wide_tb": (("sdf_basis_accum_tb", "ws_req"), ("sdf_basis_accum_tb", "pass_request")),
    "tb_combiner": (),
    "sdf_sincos": (),
    "sdf_cfr_peak_tb": (),
    "sdf_cfr_peak_raw_tb": (),
    "sdf_job_seq_tb": (),
    "sdf_ctrl_regs": (),
    "sdf_ctrl_one_branch_tb": (),
    "sdf_capture": (),
    "sdf_lut_builder": (),
    "sdf_fp_add": (),
}

# Packages with functions, whose variables the unit benches keep visible
# Verilator drops the line and branch points of a package function whose variables are hidden,
# so the coverage of these files would rest on no build.
FUNCTION_PACKAGES = ("sdf_cfr_stage_pkg", "sdf_ctrl_pkg", "sdf_solver_pkg")

# Limit the C++ compile jobs too, because parallel test workers each build
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(JOBS)

# Compile the top levels on half the cores, in as many C++ units
# Verilator joins the model's files into --output-groups units, which default to the build
# jobs, and the four-branch top's two units of about 36 MB each held up every worker that
# needed it.
LARGE_BUILDS = PORTS_ONLY + ("sdf_loop_tb_top",)
LARGE_JOBS = max(int(JOBS), len(os.sched_getaffinity(0)) // 2)

# Compile the Verilator runtime once for every build through ccache, where the machine has it
# The runtime takes about 30 processor seconds per build, more than many unit benches.
# The generated model uses a precompiled header, which ccache passes through uncached.
CCACHE = shutil.which("ccache")
os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))


def child_seconds():
    """Processor seconds of the finished child processes, which a busy machine does not inflate."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def note_time(line):
    """Print a build or run time and keep it in build/sim/times.log, because pytest hides the output of passing tests."""
    test = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0]
    if test:
        line += f", for {test}"
    print(line, flush=True)
    TIMES.parent.mkdir(parents=True, exist_ok=True)
    with open(TIMES, "a") as log:
        log.write(line + "\n")


def note_crash(test_module, toplevel, seed, reason):
    """Leave a note for CI, because an expected failure would otherwise hide a crash."""
    CRASHES.mkdir(parents=True, exist_ok=True)
    (CRASHES / f"{test_module}-{toplevel}-{seed}.txt").write_text(f"{reason}\n")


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


def ports_control(toplevel, visible=()):
    """Verilator control file that makes the signals of the top module and the named internal signals alone visible to cocotb."""
    text = f'`verilator_config\npublic_flat_rw -module "{toplevel}" -var "*"\n'
    text += "".join(f'public_flat_rw -module "{module}" -var "{signal}"\n' for module, signal in visible)
    name = f"{toplevel}-ports.vlt"
    if visible:
        name = f"{toplevel}-ports-{hashlib.sha1(text.encode()).hexdigest()[:8]}.vlt"
    path = ROOT / "build" / "sim" / name
    path.parent.mkdir(parents=True, exist_ok=True)

    # Write through a private file, because parallel workers may write it at once
    if not path.exists() or path.read_text() != text:
        scratch = path.with_name(f"{path.name}.{os.getpid()}")
        scratch.write_text(text)
        os.replace(scratch, path)
    return path


class CheckFailed(AssertionError):
    """A cocotb test ended on a failed check (AssertionError)."""


class TestError(RuntimeError):
    """A cocotb test ended on any other exception, such as a Python error or a timeout."""

    __test__ = False


class SdfVerilator(cocotb_runner.Verilator):
    """Verilator runner that can drop the blanket --public-flat-rw and set the C++ optimization."""

    def __init__(self, ports_only, optimization, jobs):
        super().__init__()
        self.ports_only = ports_only
        self.optimization = optimization
        self.jobs = jobs

    def _build_command(self):
        commands = super()._build_command()
        if self.ports_only:
            commands[0] = [argument for argument in commands[0] if argument != "--public-flat-rw"]
        commands[1][commands[1].index("-j") + 1] = str(self.jobs)
        if self.optimization:
            commands[1].append(f"OPT_FAST={self.optimization}")
        if CCACHE:
            commands[1].append("OBJCACHE=ccache")
        return commands


def run(toplevel, test_module, test_dir, filelists=("rtl/sdf.f",), extra_sources=(),
        build_name=None, parameters=None, testcase=None, seed=1, defines=None,
        extra_args=(), hierarchy=None, cover=True, plusargs=()):
    """Compile with assertions on and random initial state, run, and fail on any failed test.

    Tests with the same top level, sources, parameters, defines and arguments
    share one build, whatever build_name they give, and a file lock keeps
    parallel workers from building the same folder at once. hierarchy=True
    makes every signal visible to cocotb, the default outside PORTS_ONLY and
    BENCH_SIGNALS.
    cover=False leaves out the cover modules, which bind to RTL modules that a
    netlist does not have. plusargs go to the simulator after the default ones.
    """
    # Run one cocotb test alone when the mutant runner names it
    if os.environ.get("SDF_TESTCASE"):
        testcase = os.environ["SDF_TESTCASE"]

    sources = []
    for filelist in filelists:
        sources += read_filelist(filelist)
    sources += [Path(source) for source in extra_sources]
    if cover:
        sources += read_filelist("dv/cover/sdf_cover.f")
    if hierarchy is None:
        hierarchy = toplevel not in PORTS_ONLY and toplevel not in BENCH_SIGNALS
    if not hierarchy:
        visible = ()
        if toplevel in BENCH_SIGNALS:
            visible = BENCH_SIGNALS[toplevel] + tuple((package, "*") for package in FUNCTION_PACKAGES)
        sources.insert(0, ports_control(toplevel, visible))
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
    if COVERAGE:
        build_args += COVERAGE_ARGS
    optimization = os.environ.get("SDF_CXX_OPT") or CXX_OPT
    key = repr((toplevel, [str(source) for source in sources], sorted((parameters or {}).items()),
                sorted((defines or {}).items()), build_args, optimization))
    digest = hashlib.sha1(key.encode()).hexdigest()[:12]
    build_dir = ROOT / "build" / "sim" / f"{toplevel}-{digest}"
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    jobs = LARGE_JOBS if toplevel in LARGE_BUILDS else int(JOBS)
    runner = SdfVerilator(ports_only=not hierarchy, optimization=optimization, jobs=jobs)

    # Build once per configuration
    wait_start = time.monotonic()
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        build_start = time.monotonic()
        build_cpu = child_seconds()
        print(f"building {toplevel} in {build_dir.name} for {build_name or test_module}", flush=True)
        try:
            runner.build(
                sources=sources,
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                parameters=parameters or {},
                defines=defines or {},
                build_args=[*build_args, "--build-jobs", str(jobs), "--output-groups", str(jobs)],
                always=False,
            )
        except Exception as error:
            note_crash(test_module, toplevel, seed, f"build failed: {error}")
            raise
        fcntl.flock(lock, fcntl.LOCK_UN)
    build_end = time.monotonic()
    test_cpu = child_seconds()
    note_time(f"built {build_dir.name} in {build_end - build_start:.0f} s ({test_cpu - build_cpu:.0f} s processor) "
              f"after waiting {build_start - wait_start:.0f} s")

    print(f"running {test_module} on {toplevel}, seed {seed}", flush=True)
    extra_plusargs = list(plusargs)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *extra_plusargs]

    # Name the run's coverage file before the run, so that a run that writes none is noticed
    if COVERAGE:
        global coverage_runs
        coverage_runs += 1
        data_dir = Path(COVERAGE).resolve()
        data_dir.mkdir(parents=True, exist_ok=True)
        cases = testcase if isinstance(testcase, str) else "+".join(testcase or ["all"])
        run_name = f"{test_module}-{build_dir.name}-{cases[:60]}-{seed}-{os.getpid()}-{coverage_runs}"
        (data_dir / f"{run_name}.expected").write_text(f"{test_dir}\n")
        plusargs.append(f"+verilator+coverage+file+{data_dir / run_name}.dat")
    results_dir = ROOT / "build" / "sim" / "results"
    results_dir.mkdir(parents=True, exist_ok=True)
    results_xml = results_dir / f"{test_module}-{toplevel}-{seed}-{os.getpid()}.xml"
    results_xml.unlink(missing_ok=True)
    exit_code = 0
    try:
        results = runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            test_dir=test_dir,
            build_dir=build_dir,
            results_xml=str(results_xml),
            testcase=testcase,
            seed=seed,
            plusargs=plusargs,
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_dir),
                                                      os.environ.get("PYTHONPATH", "")])},
        )
        tree = ET.parse(results)
    except SystemExit as stop:
        # The runner exits on failed tests, and its results file then tells which check failed
        try:
            tree = ET.parse(results_xml)
        except (OSError, ET.ParseError):
            note_crash(test_module, toplevel, seed, f"simulation ended with code {stop.code} and no results")
            raise TestError(f"{test_module}: simulation ended with code {stop.code} and no results") from None
        exit_code = stop.code
        if exit_code not in (0, 1):
            note_crash(test_module, toplevel, seed, f"simulator exit code {exit_code}")
    except Exception as error:
        note_crash(test_module, toplevel, seed, f"simulation crashed: {error}")
        raise
    note_time(f"ran {test_module} ({testcase or 'all'}) on {build_dir.name} in {time.monotonic() - build_end:.0f} s "
              f"({child_seconds() - test_cpu:.0f} s processor)")
    failures = {}
    for case in tree.iter("testcase"):
        for element in (case.find("failure"), case.find("error")):
            if element is not None:
                failures[case.get("name")] = element.get("type", "unknown")
    total = len(list(tree.iter("testcase")))
    if total == 0:
        note_crash(test_module, toplevel, seed, "no test ran")
    assert total > 0, f"{test_module}: no test ran"
    if exit_code not in (0, 1) or (exit_code and not failures):
        raise TestError(f"{test_module}: simulator exit code {exit_code}, failed {sorted(failures)}")
    if not failures:
        return

    # Tell a failed check from any other exception, so an expected failure names the check
    message = f"{test_module}: failed {sorted(failures)} ({', '.join(sorted(set(failures.values())))})"
    if all(kind == "AssertionError" for kind in failures.values()):
        raise CheckFailed(message)
    raise TestError(message)


def run_top(test_module, test_dir, branches, **options):
    """Run a top-level test on the given branch count.

    The default branch count runs on sdf_top itself, so those tests share one
    build with the other default-build tests instead of building the wrapper.
    """
    if branches == DEFAULT_BRANCHES:
        run("sdf_top", test_module, test_dir, **options)
    else:
        run("sdf_tb_top", test_module, test_dir, extra_sources=(ROOT / "dv" / "tb" / "sdf_tb_top.sv",),
            parameters={"NUM_BRANCHES": branches}, **options)


def run_figures(runner, *args, **options):
    """Run a simulation through runner (run or run_top) and return the figures it wrote with write_figures.

    The checks on the figures are then separate pytest tests, each with its own outcome. A
    simulation that fails or writes no figures raises TestError, which no expected failure
    of a check accepts.
    """
    name = options.get("testcase") or options.get("build_name") or "figures"
    path = FIGURES / f"{name}-{os.getpid()}.json"
    path.parent.mkdir(parents=True, exist_ok=True)
    path.unlink(missing_ok=True)
    try:
        runner(*args, plusargs=(f"+sdf_figures={path}",), **options)
    except AssertionError as error:
        raise TestError(f"the simulation failed before its figures were judged: {error}") from error
    if not path.exists():
        raise TestError(f"the simulation wrote no figures to {path}")
    figures = json.loads(path.read_text())
    print(f"figures of {name}: {figures}", flush=True)
    return figures


def write_figures(**figures):
    """Write a simulation's figures for run_figures, from inside the cocotb test."""
    import cocotb

    path = cocotb.plusargs.get("sdf_figures")
    if path:
        Path(path).write_text(json.dumps(figures, indent=1))


# Long tests, started ahead of the others
# The first file builds sdf_top and the second the one-branch sdf_tb_top. Unit benches with
# builds of their own come next, so that on many cores the workers do not sit waiting for
# sdf_top, and the four-branch tests follow, longest first, to keep both cores of a two-core
# run busy to the end.
LONG_TESTS = [
    "dv/tests/top_loop/test_drive.py",
    "dv/tests/top_loop/test_loop_sweep.py",
    "dv/tests/cfr/test_cfr.py",
    "dv/tests/dpd/test_dpd_reset.py",
    "dv/tests/engine/test_align_tolerance_rtl.py",
    "dv/tests/ctrl/test_regfile.py",
    "dv/tests/cfr_peak/test_cfr_peak.py",
    "dv/tests/top_loop/test_loop_slot_time.py",
    "dv/tests/top_loop/test_loop_gain_drift.py",
    "dv/tests/top_sched/test_contain_trip.py",
    "dv/tests/top_sched/test_contain_capture.py",
    "dv/tests/top_sched/test_engine_slots.py",
    "dv/tests/top_sched/test_late_slot.py",
    "dv/tests/top_sched/test_engine_resets.py",
    "dv/tests/top_bittrue/test_bittrue_four_branches_dpd.py",
    "dv/tests/top_bittrue/test_bittrue_one_branch.py",
    "dv/tests/cfr/test_cfr_detector.py",
    "dv/tests/cfr/test_cfr_meters.py",
    "dv/tests/cfr/test_cfr_gate.py",
    "dv/tests/cfr/test_cfr_slot.py",
    "dv/tests/top_nr/test_nr_one_branch.py",
    "dv/tests/top_nr/test_nr_model.py",
    "dv/tests/top_bittrue/test_bittrue_four_branches.py",
    "dv/tests/top_latency/test_latency_four_branches.py",
    "dv/tests/top_bittrue/test_bittrue_four_branches_limits.py",
    "dv/tests/top_corner/test_resets.py",
    "dv/tests/top_bittrue/test_bittrue_four_branches_cfr.py",
    "dv/tests/top_latency/test_latency_one_branch.py",
    "dv/tests/top_bittrue/test_bittrue_four_branches_retune.py",
    "dv/tests/top_nr/test_nr_four_branch.py",
    "dv/tests/top_corner/test_retune.py",
    "dv/tests/combiner/test_combiner_spectrum.py",
    "dv/tests/top_corner/test_random_init.py",
    "dv/tests/top_corner/test_top_isolation.py",
    "dv/tests/ctrl/test_header.py",
    "dv/tests/top_corner/test_peak_overload.py",
    "dv/tests/top_corner/test_underflow.py",
    "dv/tests/dpd/test_dpd_bank.py",
    "dv/tests/ctrl/test_one_branch.py",
    "dv/tests/combiner/test_sincos.py",
    "dv/tests/top_loop/test_loop_model.py",
]


def pytest_collection_modifyitems(items):
    """Sort the long tests to the front when this module is loaded as a pytest plugin."""
    rank = {path: index for index, path in enumerate(LONG_TESTS)}
    items.sort(key=lambda item: rank.get(item.nodeid.split("::")[0], len(LONG_TESTS)))
