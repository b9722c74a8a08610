#!/usr/bin/env python3
"""Check the reports of the layout jobs and print their results."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_job import read_jobs  # noqa: E402

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"slack (\S+) (max|min) (none|(-?[0-9.]+) (\S+) (\S+))$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
ELAPSED = re.compile(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec")


class Missing(Exception):
    pass


def log(message):
    print(f"check: {message}", flush=True)


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def read_job(out, name):
    work = out / name
    reports = work / "reports" / "asap7" / name / "base"
    logs = work / "logs" / "asap7" / name / "base"
    if not work.is_dir():
        raise Missing("not yet run")

    # Read the summary written after the final report
    summary_path = reports / "pnr_summary.txt"
    if not summary_path.exists():
        raise Missing(f"no {shown(summary_path)}")
    result = {"slack": {}}
    for line in summary_path.read_text().splitlines():
        fields = line.split()
        match = SLACK_LINE.fullmatch(line)
        if match:
            result["slack"][(match.group(1), match.group(2))] = (
                None if match.group(3) == "none" else (float(match.group(4)), match.group(5), match.group(6)))
        elif len(fields) == 2 and fields[0] in ("cells", "macros", "unrouted"):
            result[fields[0]] = int(fields[1])
        elif len(fields) == 2 and fields[0] == "area":
            result["area"] = float(fields[1])
        elif len(fields) == 3 and fields[0] == "die":
            result["die"] = (float(fields[1]), float(fields[2]))
        else:
            raise Missing(f"line not understood in pnr_summary.txt: {line}")
    for key in ("cells", "macros", "area", "die", "unrouted"):
        if key not in result:
            raise Missing(f"pnr_summary.txt has no {key} line")
    for corner in CORNERS:
        for check in ("max", "min"):
            if (corner, check) not in result["slack"]:
                raise Missing(f"pnr_summary.txt has no {check} slack at {corner}")

    # Read the router's last violation count
    route_log = logs / "5_2_route.log"
    if not route_log.exists():
        raise Missing(f"no {shown(route_log)}")
    counts = VIOLATIONS.findall(route_log.read_text())
    if not counts:
        raise Missing("5_2_route.log has no violation count")
    result["drc"] = int(counts[-1])

    # Read the netlist simulation from X through reset
    sim_log = work / "reset_x" / "sim.log"
    if not sim_log.exists():
        raise Missing(f"no {shown(sim_log)}, run syn/pnr/reset_x.py {name}")
    netlist = work / "results" / "asap7" / name / "base" / "6_final.v"
    if not netlist.exists():
        raise Missing(f"no {shown(netlist)}")
    if sim_log.stat().st_mtime < netlist.stat().st_mtime:
        raise Missing(f"reset check is older than {netlist.name}, run syn/pnr/reset_x.py {name}")
    result["reset_x"] = "reset_x: PASS" in sim_log.read_text().splitlines()

    # Add up the elapsed time of every step
    result["seconds"] = 0.0
    for step_log in logs.glob("*.log"):
        for elapsed in ELAPSED.findall(step_log.read_text()):
            parts = [float(part) for part in elapsed.split(":")]
            result["seconds"] += sum(part * 60 ** power for power, part in enumerate(reversed(parts)))
    return result


def synthesized_cells(out, name):
    stat = out / name / "reports" / "asap7" / name / "base" / "synth_stat.txt"
    if not stat.exists():
        return None
    match = re.search(r"^\s*(\d+)\s+\S+\s+cells$", stat.read_text(), re.MULTILINE)
    return int(match.group(1)) if match else None


def problems(result):
    found = []
    if not result["reset_x"]:
        found.append("outputs unknown after reset in the netlist simulation")
    if result["unrouted"]:
        found.append(f"{result['unrouted']} unrouted nets")
    if result["drc"]:
        found.append(f"{result['drc']} router DRC violations")
    for (corner, check), path in sorted(result["slack"].items()):
        if path is None:
            found.append(f"no {check} path timed at {corner}")
        elif path[0] < 0:
            kind = "setup" if check == "max" else "hold"
            found.append(f"{kind} slack {path[0]:+.1f} ps at {corner}, {path[1]} to {path[2]}")
    return found


def slack(result, corner, check):
    path = result["slack"][(corner, check)]
    return "none" if path is None else f"{path[0]:+.0f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("jobs", nargs="*", help="jobs to check, every job of syn/pnr/jobs.tsv by default")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "flow" / "pnr")
    args = parser.parse_args()

    jobs = read_jobs()
    names = args.jobs or list(jobs)
    unknown = [name for name in names if name not in jobs]
    if unknown:
        log(f"FAILED, unknown jobs: {' '.join(unknown)}")
        return 1

    # Check each job and print its table row
    rows = []
    failed = []
    for name in names:
        try:
            result = read_job(args.out.resolve(), name)
        except Missing as reason:
            log(f"{name}: FAILED, {reason}")
            failed.append(name)
            cells = synthesized_cells(args.out.resolve(), name)
            status = "not yet run" if cells is None else f"not yet run ({cells:,} in synthesis)"
            rows.append(f"| `{name}` | {jobs[name]['unit']} | `{jobs[name]['top']}` | {status} | | | | | | | |")
            continue
        found = problems(result)
        for problem in found:
            log(f"{name}: FAILED, {problem}")
        if found:
            failed.append(name)
        else:
            log(f"{name}: passed")
        minutes = f"{result['seconds'] / 60:.0f} min"
        rows.append(f"| `{name}` | {jobs[name]['unit']} | `{jobs[name]['top']}` | {result['cells']:,} | {result['macros']} "
                    f"| {result['area']:,.0f} | {slack(result, 'WC', 'max')} / {slack(result, 'WC', 'min')} "
                    f"| {slack(result, 'BC', 'max')} / {slack(result, 'BC', 'min')} | {result['drc']} "
                    f"| {result['unrouted']} | {minutes} |")

    print()
    print("| Job | Unit and sizes | Module | Cells | Macros | Area (um2) | WC setup / hold (ps) "
          "| BC setup / hold (ps) | DRC | Unrouted | Time |")
    print("|---|---|---|---|---|---|---|---|---|---|---|")
    for row in rows:
        print(row)
    print()
    if failed:
        log(f"FAILED, {len(failed)} of {len(names)} jobs: {' '.join(failed)}")
        return 1
    log(f"passed, {len(names)} jobs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
