#!/usr/bin/env python3
"""Hierarchical ASAP7 synthesis and timing."""

import argparse
import gzip
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SYN = ROOT / "syn"
CELL_GROUPS = [
    "AO_RVT_SS_nldm_211120",
    "INVBUF_RVT_SS_nldm_220122",
    "OA_RVT_SS_nldm_211120",
    "SIMPLE_RVT_SS_nldm_211120",
]
SEQ_LIB = "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
RAM_MODELS = ["rtl/common/sdf_ram_sp.sv", "rtl/common/sdf_ram_1r1w.sv"]
STD_CELL = re.compile(r"[A-Za-z0-9]+_ASAP7_75t_R")
MACRO = re.compile(r"fake(ram7|regfile)_\d+x\d+")
STA_LINE = re.compile(r"sta: (setup|hold) (ports|internal) (none|(-?[0-9.]+) (\S+) (\S+))$")
MEMORY_LINE = re.compile(r"(\S+)\s+(\d+) x\s+(\d+) =\s+(\d+) bits  (\d+) x (\S+)$")


class Failure(Exception):
    pass


def log(message):
    print(f"synth: {message}", flush=True)


def run(command, log_path, env):
    with open(log_path, "w") as output:
        status = subprocess.run(command, cwd=ROOT, env=env, stdout=output, stderr=subprocess.STDOUT).returncode
    if status != 0:
        raise Failure(f"{' '.join(command)} exited with {status}, see {log_path}")


def expand(list_path):
    files = []
    for line in (ROOT / list_path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith("-f "):
            files += expand(line[3:].strip())
        else:
            files.append(line)
    return files


def digest(*parts):
    hasher = hashlib.sha256()
    for part in parts:
        hasher.update(part.encode() if isinstance(part, str) else part)
        hasher.update(b"\0")
    return hasher.hexdigest()


def normalized_rtlil(path):
    # Drop the global name counter and number private names in order of
    # appearance, because Yosys numbers them across the whole design and a
    # change in one module would otherwise shift the names in every other.
    text = "\n".join(line for line in path.read_text().splitlines() if not line.startswith(("autoidx", "#")))
    numbers = {}
    return re.sub(r"(?<=\$)\d+(?![\d\\])", lambda match: numbers.setdefault(match.group(0), str(len(numbers))), text)


def tool_version(command):
    return subprocess.run(command, capture_output=True, text=True).stdout.strip()


def prepare(out):
    platform = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lib" / "NLDM"
    if not os.environ.get("FLOW_HOME") or not platform.is_dir():
        raise Failure(f"no ASAP7 platform at {platform} (set FLOW_HOME)")

    # Gather the slow-corner libraries
    lib = out / "lib"
    lib.mkdir(parents=True, exist_ok=True)
    for group in CELL_GROUPS:
        target = lib / f"asap7sc7p5t_{group}.lib"
        if not target.exists():
            with gzip.open(platform / f"asap7sc7p5t_{group}.lib.gz") as source, open(target, "wb") as copy:
                shutil.copyfileobj(source, copy)
    for source in [platform / SEQ_LIB, *platform.glob("fakeram7_*.lib"), *platform.glob("fakeregfile_*.lib")]:
        if not (lib / source.name).exists():
            shutil.copy(source, lib)

    # List the sources with the synthesis RAM wrappers
    sources = expand("rtl/sdf.f")
    for model in RAM_MODELS:
        if model not in sources:
            raise Failure(f"{model} is not in rtl/sdf.f, so the RAM models cannot be replaced")
    sources = [name for name in sources if name not in RAM_MODELS] + expand("syn/ram_asap7.f")
    sources.append("syn/sdf_top_one_branch.sv")
    sources.append("syn/pnr/sdf_pnr_pkg.sv")
    sources.append("syn/sdf_top_reduced.sv")
    sources.append("syn/sdf_cfr_stage_pair.sv")
    (out / "sources.f").write_text("\n".join(sources) + "\n")

    match = re.search(r"^set clock_period ([0-9.]+)$", (SYN / "constraints.sdc").read_text(), re.MULTILINE)
    if not match:
        raise Failure("no clock_period in syn/constraints.sdc")
    return match.group(1)


def read_hierarchy(out, top):
    modules = {}
    for number, line in enumerate((out / "hierarchy.txt").read_text().splitlines(), start=1):
        fields = line.split()
        if len(fields) in (2, 3) and fields[0] == "module":
            modules[fields[1]] = {"path": fields[2] if len(fields) == 3 else "", "children": {}}
        elif len(fields) == 4 and fields[0] == "child" and fields[1] in modules and fields[3].isdigit():
            modules[fields[1]]["children"][fields[2]] = int(fields[3])
        else:
            raise Failure(f"hierarchy.txt line {number} not understood: {line}")
    if top not in modules:
        raise Failure(f"{top} is missing from hierarchy.txt")
    for name, module in modules.items():
        for child in module["children"]:
            if child not in modules:
                raise Failure(f"{name} instantiates {child}, which has no entry in hierarchy.txt")

    # Count instances from the top down
    def instances(name):
        if name == top:
            return 1
        return sum(instances(parent) * module["children"][name]
                   for parent, module in modules.items() if name in module["children"])

    for name, module in modules.items():
        module["instances"] = instances(name)
        if module["instances"] == 0:
            raise Failure(f"{name} is not instantiated under {top}")
    return modules


def undefined_inputs(path):
    # Muxes take X as the value of unassigned branches and asynchronous read
    # ports leave the clock undefined, so only other cells are reported. An X
    # elsewhere is usually an out-of-range select, which simulators read as 0
    # but the optimizer is free to fold to any constant.
    found = []
    module = cell = kind = source = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "module":
            module = words[1]
        elif words[0] == "attribute" and words[1] == "\\src":
            source = words[2].strip('"')
        elif words[0] == "wire":
            source = None
        elif words[0] == "cell":
            kind, cell = words[1], words[2]
        elif words[0] == "end":
            cell = source = None
        elif words[0] == "connect" and cell is not None:
            if kind in ("$mux", "$pmux", "$bmux", "$bwmux"):
                continue
            if kind.startswith("$mem") and re.fullmatch(r"\\(RD_)?(CLK|EN|ARST|SRST)", words[1]):
                continue
            if re.search(r"\d+'[01]*x", " ".join(words[2:])):
                found.append(f"{module} {kind} {words[1][1:]} at {source}")
    return found


def read_cells(out, name, module):
    stat = json.loads((out / "modules" / name / "stat.json").read_text())
    entries = [value for key, value in stat["modules"].items() if key.lstrip("\\") == name]
    if len(entries) != 1:
        raise Failure(f"{name}: stat.json has no entry for the module")
    cells = macros = 0
    children = {}
    for cell_type, count in entries[0]["num_cells_by_type"].items():
        cell_type = cell_type.lstrip("\\")
        if STD_CELL.fullmatch(cell_type):
            cells += count
        elif MACRO.fullmatch(cell_type):
            macros += count
        elif cell_type in module["children"]:
            children[cell_type] = count
        else:
            raise Failure(f"{name}: cell type {cell_type} in stat.json not understood")
    if children != module["children"]:
        raise Failure(f"{name}: netlist children {children} differ from the hierarchy {module['children']}")
    return cells, macros


def read_timing(out, name):
    results = {}
    lines = (out / "modules" / name / "sta.log").read_text().splitlines()
    constants_path = out / "modules" / name / "constants.txt"
    if not constants_path.exists():
        raise Failure(f"{name}: OpenSTA wrote no constants.txt, see sta.log")
    constants = set(constants_path.read_text().split())
    untimed = 0
    listing = False
    for line in lines:
        if re.fullmatch(r"Warning: There are \d+ unconstrained endpoints\.", line):
            listing = True
            continue
        if listing and line.startswith("  "):
            pin = line.strip()
            if pin in constants:
                untimed += 1
                continue
            if "/" not in pin or re.fullmatch(r"_\d+_", pin.split("/")[0]):
                raise Failure(f"{name}: unconstrained endpoint {pin}")
            continue
        listing = False
        if line.startswith("Error"):
            raise Failure(f"{name}: OpenSTA reported: {line}")
        if not line.startswith("sta: "):
            continue
        if line == "sta: constraint check failed":
            raise Failure(f"{name}: unclocked registers, unconstrained endpoints or loops, see sta.log")
        match = STA_LINE.fullmatch(line)
        if match:
            kind = (match.group(1), match.group(2))
            results[kind] = None if match.group(3) == "none" else (float(match.group(4)), match.group(5), match.group(6))
        elif not line.startswith(("sta: constraint check", "sta: model written", "sta: done")):
            raise Failure(f"{name}: sta.log line not understood: {line}")
    if untimed:
        log(f"{name}: {untimed} tied outputs left untimed")
    if "sta: done" not in lines:
        raise Failure(f"{name}: OpenSTA did not finish, see sta.log")
    for kind in [(check, group) for check in ("setup", "hold") for group in ("ports", "internal")]:
        if kind not in results:
            raise Failure(f"{name}: sta.log has no {' '.join(kind)} line")
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--keep", default="")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--netlists-only", action="store_true",
                        help="report a negative slack without failing, for a netlist simulation")
    args = parser.parse_args()

    start = time.monotonic()
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp", SYNTH_DIR=str(out), SYNTH_TOP=args.top, SYNTH_KEEP=args.keep)
    jobs = max(1, min(args.jobs, os.cpu_count() or 1))

    # Split the design into its kept modules
    period = prepare(out)
    env["SYNTH_PERIOD_PS"] = period
    log(f"splitting {args.top} at the kept modules, log in {out}/split.log")
    run(["yosys", "-q", "-l", str(out / "split.log"), "-c", str(SYN / "split.tcl")], out / "split.out", env)
    for line in (out / "split.out").read_text().splitlines():
        print(line, flush=True)
    modules = read_hierarchy(out, args.top)
    log(f"{len(modules)} modules, {sum(module['instances'] for module in modules.values())} instances")

    # Refuse undefined inputs before they are folded away
    undefined = [entry for name in modules for entry in undefined_inputs(out / "modules" / name / "rtl.il")]
    for entry in undefined:
        log(f"undefined input: {entry}")
    if undefined:
        raise Failure(f"{len(undefined)} cell inputs are undefined after elaboration")
    log("no undefined cell inputs after elaboration")

    # Key each module by its elaborated RTL, its children's ports and the scripts
    versions = tool_version(["yosys", "-V"]) + tool_version(["sta", "-version"])
    libraries = " ".join(sorted(path.name for path in (out / "lib").glob("*.lib")))
    synth_script = (SYN / "synth.tcl").read_text()
    sta_script = (SYN / "sta.tcl").read_text() + (SYN / "constraints.sdc").read_text()
    for name, module in modules.items():
        work = out / "modules" / name
        stubs = [normalized_rtlil(out / "modules" / child / "stub.il") for child in sorted(module["children"])]
        module["synth_key"] = digest(normalized_rtlil(work / "rtl.il"), *stubs, synth_script, period, versions, libraries)

    def timing_key(name):
        children = [timing_key(child) for child in sorted(modules[name]["children"])]
        return digest(modules[name]["synth_key"], *children, sta_script)

    for name, module in modules.items():
        module["sta_key"] = timing_key(name)

    def cached(name, step):
        work = out / "modules" / name
        products = {"synth": ["netlist.v", "stat.json"], "sta": ["sta.log", "model.lib"]}[step]
        key_file = work / f"{step}.key"
        return (key_file.exists() and key_file.read_text() == modules[name][f"{step}_key"]
                and all((work / product).exists() for product in products))

    def synthesize(name):
        work = out / "modules" / name
        (work / "synth.key").unlink(missing_ok=True)
        task_env = dict(env, SYNTH_MODULE=name, SYNTH_CHILDREN=" ".join(sorted(modules[name]["children"])))
        run(["yosys", "-q", "-l", str(work / "yosys.log"), "-c", str(SYN / "synth.tcl")], work / "yosys.out", task_env)
        (work / "synth.key").write_text(modules[name]["synth_key"])

    def time_module(name):
        work = out / "modules" / name
        (work / "sta.key").unlink(missing_ok=True)
        task_env = dict(env, SYNTH_MODULE=name, SYNTH_CHILDREN=" ".join(sorted(modules[name]["children"])))
        run(["sta", "-no_init", "-exit", str(SYN / "sta.tcl")], work / "sta.log", task_env)
        read_timing(out, name)
        (work / "sta.key").write_text(modules[name]["sta_key"])

    # Run the steps that are not cached, children timed before parents
    pending = {(name, step) for name in modules for step in ("synth", "sta") if not cached(name, step)}
    changed = True
    while changed:
        size = len(pending)
        for name, module in modules.items():
            if (name, "synth") in pending or any((child, "sta") in pending for child in module["children"]):
                pending.add((name, "sta"))
        changed = len(pending) != size
    done = {(name, step) for name in modules for step in ("synth", "sta")} - pending
    for name in sorted(modules):
        if (name, "synth") in done:
            log(f"{name}: netlist cached")
        if (name, "sta") in done:
            log(f"{name}: timing cached")

    def ready(task):
        name, step = task
        if step == "synth":
            return True
        return (name, "synth") in done and all((child, "sta") in done for child in modules[name]["children"])

    # Start the longest steps first, judged by the last run or else by the RTL size
    def priority(task):
        work = out / "modules" / task[0]
        history = work / f"{task[1]}.seconds"
        if history.exists():
            return (task[1] == "sta", float(history.read_text()))
        return (task[1] == "sta", (work / "rtl.il").stat().st_size / 10000)

    log(f"{len(pending)} steps to run, {jobs} at a time")
    failures = []
    started = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        running = {}
        while pending or running:
            if not failures:
                for task in sorted((task for task in pending if ready(task)), key=priority, reverse=True):
                    if len(running) >= jobs:
                        break
                    pending.discard(task)
                    started[task] = time.monotonic()
                    log(f"{task[0]}: {'synthesis' if task[1] == 'synth' else 'timing'} started")
                    running[pool.submit(synthesize if task[1] == "synth" else time_module, task[0])] = task
            if not running:
                break
            finished, _ = wait(running, return_when=FIRST_COMPLETED)
            for future in finished:
                task = running.pop(future)
                seconds = time.monotonic() - started[task]
                try:
                    future.result()
                except Failure as error:
                    failures.append(str(error))
                    log(f"{task[0]}: FAILED, {error}")
                    continue
                done.add(task)
                (out / "modules" / task[0] / f"{task[1]}.seconds").write_text(f"{seconds:.0f}\n")
                log(f"{task[0]}: {'synthesis' if task[1] == 'synth' else 'timing'} finished after {seconds:.0f} s")
    if failures or pending:
        raise Failure(f"{len(failures)} step(s) failed, {len(pending)} not run")

    # Gather cells and slack
    rows = []
    for name in sorted(modules, key=lambda name: (name != args.top, name)):
        module = modules[name]
        cells, macros = read_cells(out, name, module)
        timing = read_timing(out, name)
        rows.append((name, module["instances"], cells, macros, timing))

    total_cells = sum(instances * cells for _, instances, cells, _, _ in rows)
    total_macros = sum(instances * macros for _, instances, _, macros, _ in rows)
    candidates = []
    for name, _, _, _, timing in rows:
        kind = ("setup", "ports") if name == args.top else ("setup", "internal")
        if timing[kind] is not None:
            candidates.append((timing[kind][0], name, timing[kind][1], timing[kind][2]))
    if not candidates:
        raise Failure("no timed path in the whole design")
    worst = min(candidates)
    hold = min((timing[("hold", "ports") if name == args.top else ("hold", "internal")][0], name)
               for name, _, _, _, timing in rows
               if timing[("hold", "ports") if name == args.top else ("hold", "internal")] is not None)

    # Print the tables
    def slack_text(result):
        return "no path" if result is None else f"{result[0]:+,.0f} ps"

    print()
    log(f"{args.top} at {period} ps, slow corner, before placement")
    header = f"{'Module':<24} {'Instances':>9} {'Cells':>9} {'Cells in total':>14} {'Macros':>6} " \
             f"{'Setup slack':>11} {'Ports at budget':>15}"
    print(header)
    print("-" * len(header))
    for name, instances, cells, macros, timing in rows:
        inside = timing[("setup", "ports")] if name == args.top else timing[("setup", "internal")]
        print(f"{name:<24} {instances:>9,} {cells:>9,} {instances * cells:>14,} {macros:>6} "
              f"{slack_text(inside):>11} {slack_text(timing[('setup', 'ports')]):>15}")
    print("-" * len(header))
    print(f"{'whole design':<24} {'':>9} {'':>9} {total_cells:>14,} {total_macros:>6} {worst[0]:>+8,.0f} ps")

    print()
    log("memory macros")
    macro_count = {}
    for line in (out / "memories.txt").read_text().splitlines():
        print(line)
        match = MEMORY_LINE.fullmatch(line)
        if match:
            macro_count[match.group(6)] = macro_count.get(match.group(6), 0) + int(match.group(5))
        elif not line.rstrip().endswith("flip-flops"):
            raise Failure(f"memories.txt line not understood: {line}")
    for macro, count in sorted(macro_count.items()):
        print(f"{count:>5} x {macro}")
    if sum(macro_count.values()) != total_macros:
        raise Failure(f"the memory list gives {sum(macro_count.values())} macros, the netlists {total_macros}")

    print()
    log(f"worst setup slack {worst[0]:+.1f} ps in {worst[1]}, from {worst[2]} to {worst[3]}")
    log(f"worst hold slack {hold[0]:+.1f} ps in {hold[1]}, with an ideal clock, so it is not checked here")
    log(f"finished after {time.monotonic() - start:.0f} s")
    problems = (out / "memory_problems.txt").read_text().splitlines()
    if problems:
        raise Failure(f"{len(problems)} arrays the layout flow refuses: " + "; ".join(problems))
    failing = [candidate for candidate in candidates if candidate[0] < 0]
    if failing:
        for slack, name, start_point, end_point in sorted(failing):
            log(f"failing path in {name}: {start_point} to {end_point}, {slack:+.1f} ps")
        if not args.netlists_only:
            raise Failure(f"worst setup slack {worst[0]:+.1f} ps")
        log(f"netlists written, timing not met (worst setup slack {worst[0]:+.1f} ps)")
        return
    log(f"passed, {total_cells:,} cells, worst setup slack {worst[0]:+.1f} ps")


if __name__ == "__main__":
    try:
        main()
    except Failure as error:
        log(f"FAILED, {error}")
        sys.exit(1)
    except (OSError, KeyError, ValueError) as error:
        log(f"FAILED, report missing or not understood: {error!r}")
        sys.exit(1)
