#!/usr/bin/env python3
"""Run every row of the mutant table against its test, each in a copy of the tree."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
COPY_IGNORE = shutil.ignore_patterns("build", ".git", "__pycache__", ".pytest_cache", "*.result.xml")
PROOFS = ROOT / "dv" / "mutants" / "eqy"
MITERS = ROOT / "dv" / "mutants" / "sby"
CORES = len(os.sched_getaffinity(0))


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#") or line.split("\t")[0] == "id":
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants_run: {path}:{number} has {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def locate(row):
    """Return the index of the row's line in its file, following it if it moved."""
    path = ROOT / row["file"]
    if not path.exists():
        return None, None
    lines = path.read_text().splitlines(keepends=True)
    wanted = int(row["line"]) - 1
    if 0 <= wanted < len(lines) and lines[wanted].strip() == row["old"]:
        return lines, wanted
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return lines, None
    return lines, min(matches, key=lambda index: abs(index - wanted))


def split_test(test):
    """Split a table test into the pytest target and the cocotb test, if one is named."""
    parts = test.split("::")
    if len(parts) == 3:
        return "::".join(parts[:2]), parts[2]
    return test, None


def run_test(tree, test, log_path, timeout, jobs):
    """Run one pytest target in a tree; return (outcome, seconds)."""
    results = log_path.with_suffix(".xml")
    results.unlink(missing_ok=True)
    target, testcase = split_test(test)
    environment = dict(os.environ, PYTHONPATH=str(tree / "dv"), SDF_SIM_JOBS=str(jobs),
                       CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")))
    environment.pop("SDF_TESTCASE", None)
    if testcase:
        environment["SDF_TESTCASE"] = testcase

    # Build without coverage counters, because mutant runs are not part of the coverage figure
    environment.pop("SDF_COVERAGE", None)

    # Compile at -O0, because every mutant builds its bench for a run of a few seconds
    # A unit bench compiled in about 12 processor seconds at -O0 against 18 s at -O1, and its
    # test ran at most 2 s longer.
    environment.setdefault("SDF_CXX_OPT", "-O0")
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
               target, f"--junitxml={results}"]
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=tree, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.monotonic() - start
    seconds = time.monotonic() - start
    if status == 0:
        return "passed", seconds
    if not results.exists():
        return f"error (pytest status {status}, no results)", seconds
    cases = list(ET.parse(results).iter("testcase"))
    if not cases:
        return f"error (pytest status {status}, no test)", seconds
    for case in cases:
        for tag in ("failure", "error"):
            element = case.find(tag)
            if element is None:
                continue
            # A compile error shows as a failure raised from the runner's build call
            if re.search(r"^>\s+runner\.build\(", element.text or "", re.M):
                return "no-build", seconds

            # A misspelt cocotb test runs nothing, which is no kill. Match only the raised
            # message, because the traceback also prints the source lines of the runner.
            if testcase and (re.search(r"^E\s.*no test ran", element.text or "", re.M)
                             or "no test ran" in (element.get("message") or "")):
                return "error (no test ran)", seconds
    return "failed", seconds


def proof_of(name):
    """Return the equivalence proof of a row, an eqy file or a SymbiYosys miter, or None."""
    for path in (PROOFS / f"{name}.eqy", MITERS / f"{name}.sby"):
        if path.exists():
            return path
    return None


def run_proof(row, copy, args):
    """Prove the planted copy equivalent to the tree with eqy or sby; return (outcome, seconds)."""
    name = row["id"]
    folder = args.work / f"{name}-proof"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    log_path = args.work / f"{name}.log"

    # Link both trees under the names the proof reads
    (folder / "gold").symlink_to(ROOT)
    (folder / "gate").symlink_to(copy)
    proof = proof_of(name)
    tool = "eqy" if proof.suffix == ".eqy" else "sby"
    if tool == "eqy":
        command = ["eqy", "-j", "2", "-f", str(proof), "-d", "work"]
    else:
        command = ["sby", "-j", "2", "--sequential", "-f", "--prefix", "work", str(proof)]
    print(f"mutants_run: {name} proving equivalence with {' '.join(command)}", flush=True)

    start = time.monotonic()
    environment = dict(os.environ, TMPDIR="/tmp")
    try:
        with open(log_path, "w") as log:
            process = subprocess.Popen(command, cwd=folder, env=environment, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                status = process.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "proof-timeout", time.monotonic() - start
    except FileNotFoundError:
        return f"proof-error ({tool} not found)", 0.0
    seconds = time.monotonic() - start

    # Count only a proof that the tool itself reports as passed, every sby task included
    text = log_path.read_text(errors="replace")
    verdicts = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    folders = [work for work in sorted(folder.glob("work*")) if (work / "status").exists() or tool == "eqy"]
    if (status == 0 and verdicts and all(verdict[0] == "PASS" for verdict in verdicts) and folders
            and all((work / "PASS").exists() for work in folders)):
        return "equivalent", seconds
    failed = [verdict[0] for verdict in verdicts if verdict[0] != "PASS"]
    if failed:
        return f"proof-{failed[0].lower()}", seconds
    return f"proof-error ({tool} status {status})", seconds


def earlier_results(path, tests):
    """Read the outcome and seconds of each table test from an earlier pytest run of this tree.

    A test counts only if every test file under it appears in the run, so a
    run of a few files leaves the others to a baseline run of their own.
    """
    cases = {}
    for case in ET.parse(path).iter("testcase"):
        outcome = "passed"
        for tag in ("failure", "error", "skipped"):
            element = case.find(tag)
            if element is not None:
                known = tag == "skipped" and element.get("type") == "pytest.xfail"
                outcome = "passed" if known else tag
        cases.setdefault(case.get("classname"), []).append(
            (case.get("name"), outcome, float(case.get("time") or 0)))
    found = {}
    for test in tests:
        # A named cocotb test is one of the tests of its pytest function, which stands for it
        target, _, function = split_test(test)[0].partition("::")
        folder = ROOT / target
        files = sorted(folder.rglob("test_*.py")) if folder.is_dir() else [folder]
        modules = [".".join(file.relative_to(ROOT).with_suffix("").parts) for file in files]
        if not modules or any(module not in cases for module in modules):
            continue
        results = [(outcome, seconds) for module in modules for name, outcome, seconds in cases[module]
                   if not function or name == function]
        if not results:
            continue
        outcome = "passed" if all(result[0] == "passed" for result in results) else "failed"
        found[test] = (outcome, sum(result[1] for result in results))
    return found


def run_row(row, args, baseline):
    """Plant one fault in a fresh copy and run its test."""
    name = row["id"]
    where = f"{row['file']}:{row['line']}"
    if baseline.get(row["test"], "passed") != "passed":
        print(f"mutants_run: {name} not run, {row['test']} fails without the fault", flush=True)
        return "baseline-failed", 0.0, f"test fails without the fault ({baseline[row['test']]})"
    lines, index = locate(row)
    if index is None:
        return "gone", 0.0, f"line not found in {row['file']}"

    # Check that a named cocotb test exists, because a filter that matches nothing fails the run
    _, testcase = split_test(row["test"])
    folder = (ROOT / row["test"].split("::")[0]).parent
    if testcase and not any(f"async def {testcase}(" in path.read_text() for path in folder.glob("*.py")):
        print(f"mutants_run: {name} names cocotb test {testcase}, which {folder.relative_to(ROOT)} does not have",
              flush=True)
        return "error (no such cocotb test)", 0.0, f"no cocotb test {testcase}"
    note = "" if index + 1 == int(row["line"]) else f"line moved to {index + 1}"

    copy = args.work / name
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=COPY_IGNORE)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    (copy / row["file"]).write_text("".join(lines))
    print(f"mutants_run: {name} planted at {where} ({row['operator']}), running {row['test']}",
          flush=True)

    if proof_of(name):
        outcome, seconds = run_proof(row, copy, args)
    else:
        outcome, seconds = run_test(copy, row["test"], args.work / f"{name}.log", args.timeout,
                                    args.sim_jobs)
        outcome = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    if not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    print(f"mutants_run: {name} {outcome} in {seconds:.0f} s {note}".rstrip(), flush=True)
    return outcome, seconds, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--jobs", type=int, default=CORES, help="mutants run at once")
    parser.add_argument("--timeout", type=float, default=900, help="wall-clock limit per run in seconds")
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--unit", nargs="*", help="units to run")
    parser.add_argument("--work", default="build/mutants", help="folder for the copies and logs")
    parser.add_argument("--no-baseline", action="store_true", help="skip the fault-free run of each test")
    parser.add_argument("--baseline-results", help="pytest results of this tree to take the fault-free runs from")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    args = parser.parse_args()
    args.work = ROOT / args.work
    args.sim_jobs = 1 if args.jobs >= CORES else 2

    table = ROOT / args.table
    if not table.exists():
        sys.exit(f"mutants_run: {args.table} not found")
    rows = read_table(table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    args.work.mkdir(parents=True, exist_ok=True)
    results_path = args.work / "results.tsv"
    print(f"mutants_run: {len(rows)} rows from {args.table}", flush=True)
    if not rows:
        results_path.write_text("id\toutcome\n")
        print("mutants_run: no row to run, so no mutant was run", flush=True)
        print("0 killed, 0 survived", flush=True)
        return

    # Take fault-free runs from an earlier run of this tree
    tests = sorted({row["test"] for row in rows if not proof_of(row["id"])})
    baseline, seconds_of = {}, {}
    if args.baseline_results and not args.no_baseline:
        args.baseline_results = ROOT / args.baseline_results
        if not args.baseline_results.exists():
            sys.exit(f"mutants_run: {args.baseline_results} not found")
        for test, (outcome, seconds) in earlier_results(args.baseline_results, tests).items():
            baseline[test], seconds_of[test] = outcome, seconds
            print(f"mutants_run: baseline {test}: {outcome} in {args.baseline_results}", flush=True)

    # Run the other tests without a fault in this tree, sharing its builds
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if not args.no_baseline:
            missing = [test for test in tests if test not in baseline]
            futures = {}
            for number, test in enumerate(missing):
                print(f"mutants_run: baseline run of {test}", flush=True)
                futures[test] = pool.submit(run_test, ROOT, test, args.work / f"baseline-{number}.log",
                                            args.timeout, args.sim_jobs)
            for test in missing:
                baseline[test], seconds_of[test] = futures[test].result()
                print(f"mutants_run: baseline {test}: {baseline[test]} in {seconds_of[test]:.0f} s",
                      flush=True)

        # Start the equivalence proofs first, then the longest tests
        # A proof takes several minutes, longer than any test, so left to the end it runs alone.
        order = sorted(rows, key=lambda row: (not proof_of(row["id"]),
                                              -seconds_of.get(row["test"], 0)))
        print(f"mutants_run: running {len(rows)} mutants, {args.jobs} at once", flush=True)
        futures = {row["id"]: pool.submit(run_row, row, args, baseline) for row in order}
        outcomes = {row["id"]: futures[row["id"]].result() for row in rows}

    # Report
    results_path.write_text("id\toutcome\n" + "".join(
        f"{row['id']}\t{outcomes[row['id']][0]}\n" for row in rows))
    print()
    print(f"{'id':6} {'unit':10} {'class':9} {'operator':14} {'outcome':16} where")
    for row in rows:
        outcome, seconds, note = outcomes[row["id"]]
        print(f"{row['id']:6} {row['unit']:10} {row['class']:9} {row['operator']:14} {outcome:16} "
              f"{row['file']}:{row['line']} {note}".rstrip())
    counts = {}
    for outcome, _, _ in outcomes.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    others = {key: value for key, value in counts.items() if key not in ("killed", "equivalent", "survived")}
    if others:
        print("not counted as killed or equivalent: " + ", ".join(f"{value} {key}" for key, value in sorted(others.items())))
        print("rows that do not build or whose line is gone leave the table")
    print(f"{counts.get('killed', 0)} killed, {counts.get('equivalent', 0)} proved equivalent, "
          f"{counts.get('survived', 0)} survived", flush=True)
    if counts.get("killed", 0) + counts.get("equivalent", 0) != len(rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
