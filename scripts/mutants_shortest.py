#!/usr/bin/env python3
"""Find the shortest cocotb test that kills each mutant of the table."""

import argparse
import os
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor

from mutants_run import COLUMNS, COPY_IGNORE, PROOFS, ROOT, locate, read_table, split_test


def plant(row, work):
    """Copy the tree and plant the row's fault; return the copy, or None if the line is gone."""
    lines, index = locate(row)
    if index is None:
        return None
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=COPY_IGNORE)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    (copy / row["file"]).write_text("".join(lines))
    return copy


def collect(copy, target):
    """Pytest node ids under a target."""
    result = subprocess.run([sys.executable, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider",
                             target], cwd=copy, env=dict(os.environ, PYTHONPATH=str(copy / "dv")),
                            capture_output=True, text=True)
    return [line.strip() for line in result.stdout.splitlines() if "::" in line and not line.startswith(" ")]


def cocotb_cases(results_dir, before):
    """Outcome and seconds of every cocotb test in the results written since `before`."""
    cases = []
    for path in sorted(results_dir.glob("*.xml")):
        if path.stat().st_mtime < before:
            continue
        for case in ET.parse(path).iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            cases.append((case.get("name"), failed, float(case.get("time") or 0)))
    return cases


def search(row, args):
    """Run every test under the row's target in one planted copy, one pytest item at a time."""
    name = row["id"]
    copy = plant(row, args.work)
    if copy is None:
        return name, None, "line gone"
    target, _ = split_test(row["test"])
    nodes = collect(copy, target)
    print(f"mutants_shortest: {name} planted, {len(nodes)} pytest items under {target}", flush=True)
    environment = dict(os.environ, PYTHONPATH=str(copy / "dv"), SDF_SIM_JOBS=str(args.sim_jobs),
                       CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")))
    for variable in ("SDF_COVERAGE", "SDF_TESTCASE"):
        environment.pop(variable, None)
    results_dir = copy / "build" / "sim" / "results"
    kills = []
    for node in nodes:
        before = time.time()
        log = args.work / f"{name}-search.log"
        with open(log, "a") as handle:
            try:
                subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", node],
                               cwd=copy, env=environment, stdout=handle, stderr=subprocess.STDOUT,
                               timeout=args.timeout)
            except subprocess.TimeoutExpired:
                print(f"mutants_shortest: {name} {node} timed out", flush=True)
                continue
        cases = cocotb_cases(results_dir, before) if results_dir.exists() else []
        for case, failed, seconds in cases:
            print(f"mutants_shortest: {name} {node}::{case} {'kills' if failed else 'passes'} in {seconds:.0f} s",
                  flush=True)
            if failed:
                kills.append((seconds, f"{node}::{case}"))
    if not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    if not kills:
        return name, None, "no cocotb test kills it"
    seconds, test = min(kills)
    print(f"mutants_shortest: {name} shortest kill {test} in {seconds:.0f} s", flush=True)
    return name, test, f"{seconds:.0f} s"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--only", nargs="*", help="row ids to search")
    parser.add_argument("--jobs", type=int, default=2, help="mutants searched at once")
    parser.add_argument("--timeout", type=float, default=1800, help="wall-clock limit per pytest item in seconds")
    parser.add_argument("--work", default="build/mutants-shortest", help="folder for the copies and logs")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--write", action="store_true", help="write the shortest kills into the table")
    args = parser.parse_args()
    args.work = ROOT / args.work
    args.work.mkdir(parents=True, exist_ok=True)
    args.sim_jobs = 2

    # Pick the rows that a test kills
    table = ROOT / args.table
    rows = [row for row in read_table(table) if not (PROOFS / f"{row['id']}.eqy").exists()]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    print(f"mutants_shortest: searching {len(rows)} rows, {args.jobs} at once", flush=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        found = list(pool.map(lambda row: search(row, args), rows))

    # Report and update the table
    shortest = {}
    for name, test, note in found:
        print(f"{name:6} {test or '-'} ({note})")
        if test:
            shortest[name] = test
    if args.write and shortest:
        lines = table.read_text().splitlines(keepends=True)
        for number, line in enumerate(lines):
            fields = line.rstrip("\n").split("\t")
            if len(fields) == len(COLUMNS) and fields[0] in shortest:
                fields[-1] = shortest[fields[0]]
                lines[number] = "\t".join(fields) + "\n"
        table.write_text("".join(lines))
        print(f"mutants_shortest: wrote {len(shortest)} tests into {args.table}")


if __name__ == "__main__":
    main()
