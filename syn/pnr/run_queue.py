#!/usr/bin/env python3
"""Run layout jobs of syn/pnr/jobs.tsv side by side within the machine's memory."""

import argparse
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PNR = ROOT / "syn" / "pnr"
sys.path.insert(0, str(PNR))
from run_job import read_jobs  # noqa: E402


def log(message):
    print(f"pnr: {message}", flush=True)


def machine_memory():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemTotal:"):
            return int(line.split()[1]) / 2**20
    raise RuntimeError("no MemTotal in /proc/meminfo")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("jobs", nargs="*", help="jobs to run, every job of syn/pnr/jobs.tsv by default")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "flow" / "pnr")
    parser.add_argument("--cores", default=str(os.cpu_count()))
    parser.add_argument("--parallel", type=int, default=2)
    parser.add_argument("--memory", type=float, default=0.0,
                        help="memory in GB for all running jobs, the machine's less 2 GB if 0")
    args = parser.parse_args()

    jobs = read_jobs()
    names = args.jobs or list(jobs)
    unknown = [name for name in names if name not in jobs]
    if unknown:
        log(f"FAILED, unknown jobs: {' '.join(unknown)}")
        return 1
    budget = args.memory or machine_memory() - 2
    log(f"{len(names)} jobs, at most {args.parallel} at a time within {budget:.1f} GB, {args.cores} cores each")

    # Refuse a job that cannot fit alone
    failed = {}
    for name in names:
        if jobs[name]["memory"] > budget:
            failed[name] = f"reserves {jobs[name]['memory']:g} GB, more than the {budget:.1f} GB for all jobs"
            log(f"{name}: FAILED, {failed[name]}")

    # Start the largest ready job that fits beside the running ones
    waiting = sorted((name for name in names if name not in failed), key=lambda name: -jobs[name]["memory"])
    running = {}
    passed = set()
    while waiting or running:
        for name in list(waiting):
            blocked = [block for block in jobs[name]["blocks"] if block in failed]
            if blocked:
                waiting.remove(name)
                failed[name] = f"block {blocked[0]} failed"
                log(f"{name}: FAILED, {failed[name]}")
        ready = [name for name in waiting
                 if all(block in passed or block not in names for block in jobs[name]["blocks"])]
        reserved = sum(jobs[name]["memory"] for name in running)
        for name in ready:
            if len(running) >= args.parallel or reserved + jobs[name]["memory"] > budget:
                continue
            command = (f"{sys.executable} {PNR / 'run_job.py'} {name} --out {args.out} --cores {args.cores}"
                       f" && {sys.executable} {PNR / 'reset_x.py'} {name} --out {args.out}")
            running[name] = subprocess.Popen(["bash", "-c", command], cwd=ROOT)
            waiting.remove(name)
            reserved += jobs[name]["memory"]
            log(f"{name}: started, {jobs[name]['memory']:g} GB reserved, {reserved:g} GB in all")
        if not running and waiting:
            for name in waiting:
                failed[name] = "its blocks were not run"
                log(f"{name}: FAILED, {failed[name]}")
            break

        # Collect the jobs that ended
        time.sleep(5)
        for name, process in list(running.items()):
            status = process.poll()
            if status is None:
                continue
            del running[name]
            if status == 0:
                passed.add(name)
                log(f"{name}: finished")
            else:
                failed[name] = f"exited with {status}"
                log(f"{name}: FAILED, {failed[name]}")

    if failed:
        log(f"FAILED, {len(failed)} of {len(names)} jobs: {' '.join(failed)}")
        return 1
    log(f"all {len(names)} jobs finished")
    return 0


if __name__ == "__main__":
    sys.exit(main())
