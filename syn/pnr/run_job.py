#!/usr/bin/env python3
"""Run one layout job of syn/pnr/jobs.tsv in the OpenROAD flow."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PNR = ROOT / "syn" / "pnr"
sys.path.insert(0, str(ROOT / "syn"))
from synth import RAM_MODELS, expand  # noqa: E402


def log(message):
    print(f"pnr: {message}", flush=True)


def read_jobs():
    jobs = {}
    for line in (PNR / "jobs.tsv").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, top, wrapper, parameters, blocks, utilization, density, memory, unit = line.split("\t")
        jobs[name] = {"top": top, "wrapper": wrapper, "parameters": parameters, "utilization": utilization,
                      "density": density, "memory": float(memory), "unit": unit,
                      "blocks": [] if blocks == "-" else blocks.split(",")}

    # Mark the jobs that other jobs place as blocks
    for name, job in jobs.items():
        job["role"] = "parent" if job["blocks"] else "flat"
    for name, job in jobs.items():
        for block in job["blocks"]:
            if block not in jobs or jobs[block]["blocks"] or jobs[block]["wrapper"] != "-":
                raise ValueError(f"{name}: block {block} must be a job of its own module without blocks")
            jobs[block]["role"] = "block"
    return jobs


def results(out, name):
    return out / name / "results" / "asap7" / name / "base"


def block_views(out, jobs, job):
    views = {"PNR_BLOCK_LEFS": [], "PNR_BLOCK_WC_LIBS": [], "PNR_BLOCK_BC_LIBS": [], "PNR_BLOCK_GDS": []}
    for block in job["blocks"]:
        folder = results(out, block)
        top = jobs[block]["top"]
        files = {"PNR_BLOCK_LEFS": folder / f"{top}.lef", "PNR_BLOCK_WC_LIBS": folder / f"{top}_WC.lib",
                 "PNR_BLOCK_BC_LIBS": folder / f"{top}_BC.lib", "PNR_BLOCK_GDS": folder / "6_final.gds"}
        for key, path in files.items():
            if not path.exists():
                raise FileNotFoundError(f"no {path}, lay out block {block} first")
            views[key].append(str(path))
    return {key: " ".join(paths) for key, paths in views.items()}


def sources(job):
    files = [name for name in expand("rtl/sdf.f") if name not in RAM_MODELS] + expand("syn/ram_asap7.f")
    if job["wrapper"] != "-":
        files += ["syn/pnr/sdf_pnr_pkg.sv", f"syn/pnr/{job['wrapper']}"]
    return [str(ROOT / name) for name in files]


def block_stubs(out, jobs, job, work, files):
    # Replace each block's RTL by a module of its ports alone, written from
    # its routed netlist. The frontend passes the localparams of a module's
    # RTL as parameters of a black-boxed instance, which the block's Liberty
    # cell lacks.
    for block in job["blocks"]:
        top = jobs[block]["top"]
        rtl = [name for name in files if Path(name).name == f"{top}.sv"]
        if len(rtl) != 1:
            raise FileNotFoundError(f"no single RTL file {top}.sv for block {block}")
        netlist = (results(out, block) / "6_final.v").read_text()
        start = re.search(rf"^module {re.escape(top)}\s*\(", netlist, re.MULTILINE)
        if not start:
            raise FileNotFoundError(f"no module {top} in the netlist of block {block}")
        header = netlist[start.start():netlist.index(";", start.start()) + 1]
        body = netlist[start.end():netlist.index("endmodule", start.start())]
        ports = [line.strip() for line in body.splitlines() if re.match(r"\s*(input|output|inout)\b", line)]
        stub = work / "stubs" / f"{top}.v"
        stub.parent.mkdir(exist_ok=True)
        stub.write_text("\n".join([header, *ports, "endmodule", ""]))
        files[files.index(rtl[0])] = str(stub)
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("job")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "flow" / "pnr")
    parser.add_argument("--cores", default=str(os.cpu_count()))
    parser.add_argument("--target", default="finish", help="flow target, finish for the whole layout")
    args = parser.parse_args()

    jobs = read_jobs()
    if args.job not in jobs:
        log(f"FAILED, no job {args.job} in syn/pnr/jobs.tsv (jobs: {' '.join(jobs)})")
        return 1
    job = jobs[args.job]
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home or not Path(flow_home, "Makefile").exists():
        log("FAILED, no OpenROAD flow at FLOW_HOME")
        return 1

    # Set up the job folder and its settings
    work = (args.out / args.job).resolve()
    work.mkdir(parents=True, exist_ok=True)
    try:
        files = block_stubs(args.out.resolve(), jobs, job, work, sources(job))
    except FileNotFoundError as error:
        log(f"{args.job}: FAILED, {error}")
        return 1
    env = dict(os.environ, TMPDIR="/tmp", PNR_HOME=str(PNR), PNR_JOB=args.job, PNR_TOP=job["top"],
               PNR_SOURCES=" ".join(files), PNR_UTILIZATION=job["utilization"],
               PNR_DENSITY=job["density"], NUM_CORES=args.cores, WORK_HOME=str(work))
    try:
        env.update(block_views(args.out.resolve(), jobs, job))
    except FileNotFoundError as error:
        log(f"{args.job}: FAILED, {error}")
        return 1
    env["PNR_ROLE"] = job["role"]

    # Start the flow as a make of its own. Under make pnr the job inherits the
    # parallel and keep-going flags, and the flow's steps then look for files
    # that an earlier step has not yet written.
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    if job["parameters"] != "-":
        env["VERILOG_TOP_PARAMS"] = " ".join(job["parameters"].replace("=", " ").split(","))
    command = ["make", "-f", f"{flow_home}/Makefile", f"DESIGN_CONFIG={PNR / 'config.mk'}", args.target]

    # Run the flow with its output in the job folder
    log_path = work / "flow.log"
    log(f"{args.job}: {job['top']} ({job['role']}) on {args.cores} cores, log in {log_path}")
    start = time.monotonic()
    with open(log_path, "w") as output:
        status = subprocess.run(command, cwd=work, env=env, stdout=output, stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - start
    (work / "seconds.txt").write_text(f"{seconds:.0f}\n")
    if status != 0:
        log(f"{args.job}: FAILED, flow exited with {status} after {seconds:.0f} s, see {log_path}")
        return 1
    log(f"{args.job}: flow finished after {seconds:.0f} s")

    # Write the abstract that parents place
    if job["role"] == "block" and args.target == "finish":
        with open(work / "abstract.log", "w") as output:
            status = subprocess.run(command[:-1] + ["generate_abstract"], cwd=work, env=env, stdout=output,
                                    stderr=subprocess.STDOUT).returncode
        if status != 0:
            log(f"{args.job}: FAILED, abstract not written, see {work / 'abstract.log'}")
            return 1
        log(f"{args.job}: abstract written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
