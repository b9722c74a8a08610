#!/usr/bin/env python3
"""Coverage report of the RTL from the runs of make test."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BRANCH_COMMENTS = ("if", "else", "cond_then", "cond_else")
USER_TYPES = ("user", "covergroup")


BELOW_TARGET = 3


def parse_span(text, first):
    """Lines of a point's span, written as "3,6-9"; the point's own line when it has none."""
    lines = set()
    for part in filter(None, (text or "").split(",")):
        start, _, end = part.partition("-")
        lines.update(range(int(start), int(end or start) + 1))
    return lines or {first}


def read_points(path):
    """Every point of a Verilator coverage file as a dictionary of its keys and its count."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        keys["count"] = int(match.group(2))
        file = Path(keys.get("f", ""))
        if file.is_absolute() and file.is_relative_to(ROOT):
            file = file.relative_to(ROOT)
        keys["f"] = file.as_posix()
        keys["l"] = int(keys.get("l", 0))
        points.append(keys)
    return points


def simulation_regions(path):
    """Lines between `ifndef SYNTHESIS and its `else or `endif."""
    lines, depth, inside = set(), 0, False
    for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
        word = text.strip().split()
        directive = word[0] if word else ""
        if not inside and directive == "`ifndef" and word[1:2] == ["SYNTHESIS"]:
            inside, depth = True, 0
        elif inside and directive in ("`ifdef", "`ifndef"):
            depth += 1
        elif inside and directive in ("`else", "`endif") and depth == 0:
            inside = False
        elif inside and directive == "`endif":
            depth -= 1
        if inside:
            lines.add(number)
    return lines


def read_exclusions(path):
    """Rules of the exclusion file: file pattern, lines, reason."""
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"coverage: {path}:{number} needs a file pattern, lines and a reason, tab-separated")
        pattern, lines, reason = (field.strip() for field in fields)
        if not re.fullmatch(r"all|none|simulation-only|\d+(-\d+)?(,\d+(-\d+)?)*", lines):
            sys.exit(f"coverage: {path}:{number}: lines must be all, none, simulation-only or numbers, not {lines}")
        rules.append({"pattern": pattern, "lines": lines, "reason": reason, "where": f"{path.name}:{number}",
                      "points": 0})
    return rules


def rule_for(rules, file, line, regions):
    """The first exclusion rule that covers a line of a file, or None."""
    for rule in rules:
        if rule["lines"] == "none" or not fnmatch.fnmatch(file, rule["pattern"]):
            continue
        if rule["lines"] == "all":
            return rule
        if rule["lines"] == "simulation-only":
            if file not in regions:
                regions[file] = simulation_regions(file)
            if line in regions[file]:
                return rule
        elif line in parse_span(rule["lines"], 0):
            return rule
    return None


def read_known(path):
    known = {}
    if path.exists():
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            if not line.strip() or line.startswith("#"):
                continue
            name, _, reason = line.partition("\t")
            if not reason.strip():
                sys.exit(f"coverage: {path}:{number} needs a cover point name and a reason, tab-separated")
            known[name.strip()] = reason.strip()
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default="build/flow/coverage/data", help="folder of the runs' coverage files")
    parser.add_argument("--out", default="build/flow/coverage", help="folder for the merged data and the report")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known", default="dv/coverage/known_misses.txt")
    parser.add_argument("--line-limit", type=float, default=90.0)
    parser.add_argument("--branch-limit", type=float, default=90.0)
    args = parser.parse_args()
    data, out = ROOT / args.data, ROOT / args.out
    problems = []

    # Check that every run wrote its data
    expected = sorted(data.glob("*.expected")) if data.is_dir() else []
    if not expected:
        sys.exit(f"coverage: FAILED, no run recorded in {args.data}, run make test first")
    files = []
    for marker in expected:
        dat = marker.with_suffix(".dat")
        if dat.exists() and dat.stat().st_size > 0:
            files.append(dat)
        else:
            problems.append(f"run {marker.stem} wrote no coverage data")
    print(f"coverage: {len(files)} data files of {len(expected)} runs in {args.data}", flush=True)
    if not files:
        sys.exit("coverage: FAILED, no data to merge")

    # Merge with verilator_coverage
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    print(f"coverage: merging into {merged.relative_to(ROOT)}", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)], check=True)

    # Sort the points of the RTL into lines and branches
    rules = read_exclusions(ROOT / args.exclusions)
    regions = {}
    line_count = defaultdict(int)
    branches = {}
    user = {}
    for point in read_points(merged):
        file, line, kind, comment = point["f"], point["l"], point.get("t", ""), point.get("o", "")
        if kind in USER_TYPES:
            name = point.get("h", comment) if kind == "covergroup" else comment or point.get("h", "")
            key = f"{file}:{line} {name}"
            user[key] = max(user.get(key, 0), point["count"])
            continue
        if not file.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        rule = rule_for(rules, file, line, regions)
        if rule:
            rule["points"] += 1
            continue
        if comment in BRANCH_COMMENTS or comment.startswith("case"):
            key = (file, line, point.get("n", ""), comment)
            branches[key] = max(branches.get(key, 0), point["count"])
        for number in parse_span(point.get("S"), line):
            line_count[(file, number)] = max(line_count[(file, number)], point["count"])

    # Find RTL files without a point
    seen = {file for file, _ in line_count} | {key[0] for key in branches}
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        file = path.relative_to(ROOT).as_posix()
        whole_file = any(rule["lines"] in ("all", "none") and fnmatch.fnmatch(file, rule["pattern"]) for rule in rules)
        if file not in seen and not whole_file:
            problems.append(f"{file} has no coverage point in any run and no exclusion")

    # Add up per unit and for the whole RTL
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in line_count.items():
        for unit in (file.split("/")[1], "whole RTL"):
            units[unit][0] += count > 0
            units[unit][1] += 1
    for (file, *_), count in branches.items():
        for unit in (file.split("/")[1], "whole RTL"):
            units[unit][2] += count > 0
            units[unit][3] += 1
    report = [f"{'unit':12} {'lines':>16} {'branches':>16}"]
    for unit in sorted(units, key=lambda name: (name == "whole RTL", name)):
        lines_hit, lines, branches_hit, branch_total = units[unit]
        report.append(f"{unit:12} {percent(lines_hit, lines):6.1f}% {lines_hit:4}/{lines:<4} "
                      f"{percent(branches_hit, branch_total):6.1f}% {branches_hit:4}/{branch_total:<4}")
    whole = units["whole RTL"]
    line_figure, branch_figure = percent(whole[0], whole[1]), percent(whole[2], whole[3])
    misses = []
    if line_figure < args.line_limit:
        misses.append(f"lines {line_figure:.1f}% below {args.line_limit:g}%")
    if branch_figure < args.branch_limit:
        misses.append(f"branches {branch_figure:.1f}% below {args.branch_limit:g}%")
    for unit, (lines_hit, lines, branches_hit, branch_total) in sorted(units.items()):
        if unit != "whole RTL" and (percent(lines_hit, lines) < args.line_limit
                                    or percent(branches_hit, branch_total) < args.branch_limit):
            report.append(f"unit {unit} is below {args.line_limit:g}% of lines or "
                          f"{args.branch_limit:g}% of branches")

    # List the lines and branches never reached
    missed = [f"  {file}:{number}" for (file, number), count in sorted(line_count.items()) if count == 0]
    missed_branches = [f"  {file}:{line} {comment}" for (file, line, _, comment), count in sorted(branches.items())
                       if count == 0]
    (out / "missed.txt").write_text("lines never reached\n" + "\n".join(missed) + "\nbranches never taken\n"
                                    + "\n".join(missed_branches) + "\n")

    # Check the cover points
    known = read_known(ROOT / args.known)
    if not user:
        problems.append("no cover point in the data")
    for key, count in sorted(user.items()):
        name = key.split(" ", 1)[1]
        if count:
            report.append(f"cover point hit {count} times: {key}")
        elif name in known or key in known:
            report.append(f"cover point never hit, known issue: {key} ({known.get(name) or known.get(key)})")
        else:
            report.append(f"cover point never hit: {key}")
            misses.append(f"cover point {key} never hit")

    # Report the exclusions
    for rule in rules:
        report.append(f"exclusion {rule['where']} ({rule['pattern']}, {rule['lines']}): "
                      f"{rule['points']} points, {rule['reason']}")

    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text + "".join(f"FAILED: {problem}\n" for problem in problems)
                                    + "".join(f"BELOW TARGET: {miss}\n" for miss in misses))
    print(text, end="")
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
          f"{sum(1 for count in user.values() if count)} of {len(user)} cover points hit, "
          f"report in {(out / 'report.txt').relative_to(ROOT)}, missed lines and branches in "
          f"{(out / 'missed.txt').relative_to(ROOT)}")
    for problem in problems:
        print(f"coverage: FAILED, {problem}")
    for miss in misses:
        print(f"coverage: BELOW TARGET, {miss}")

    # Tell a target missed on complete data from a check that could not run
    if problems:
        sys.exit(1)
    if misses:
        sys.exit(BELOW_TARGET)
    print("coverage: passed")


if __name__ == "__main__":
    main()
