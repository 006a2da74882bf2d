#!/usr/bin/env python3
"""Run the SymbiYosys proofs in formal/ and fail unless every one passes."""
import argparse
import concurrent.futures
import json
import os
import signal
import subprocess
import sys
import time

# Proof folder and unit file lists (checkers left out)
PROOFS = {
    "queue_order": ["rtl/qm/qm.f"],
    "ats_conformance": ["rtl/ats/ats.f"],
    "cell_conservation": ["rtl/bm/bm.f"],
    "frer_recovery": ["formal/frer_recovery/units.f"],
    "txsel_preempt": ["formal/txsel_preempt/units.f"],
    "read_bound": ["rtl/bm/bm.f"],
    "cut_read_order": ["rtl/bm/bm.f"],
}
COMMON = ["rtl/gg_pkg.sv", "rtl/models/fakeregfile_128x64.sv", "rtl/common/gg_ram_1p_tile.sv", "rtl/common/gg_fifo.sv", "rtl/common/gg_rr_arb.sv",
          "rtl/common/gg_ram_1p.sv", "rtl/common/gg_ram_1r1w.sv"]


def read_list(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                files += read_list(line[3:].strip())
            else:
                files.append(line)
    return files


def sources(name):
    files = list(COMMON)
    for unit_list in PROOFS[name]:
        files += [f for f in read_list(unit_list) if not f.endswith("_chk.sv")]
    folder = os.path.join("formal", name)
    files += sorted(os.path.join(folder, f) for f in os.listdir(folder)
                    if f.endswith(".sv") and not f.startswith("tb_"))
    return [os.path.abspath(f) for f in files]


def tasks(sby):
    names = []
    with open(sby) as handle:
        inside = False
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                inside = line == "[tasks]"
            elif inside and line:
                names.append(line.split()[0])
    return names or [None]


def run(name, task, build, timeout):
    label = label_of(name, task)
    work = os.path.join(build, label)
    sby = os.path.abspath(os.path.join("formal", name, name + ".sby"))
    start = time.time()
    # The task gets a session of its own, so that a timeout also ends the
    # solver processes under sby, which would otherwise keep their cores
    proc = subprocess.Popen(["sby", "-f", "-d", os.path.abspath(work), sby] +
                            ([task] if task else []), cwd=build, start_new_session=True,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        try:
            output, _ = proc.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            output, _ = proc.communicate()
        output = (output or "") + "\nwall-clock limit reached\n"
    with open(os.path.join(build, label + ".log"), "w") as handle:
        handle.write(output)
    status = "ERROR"
    process = None
    for line in output.splitlines():
        if "DONE (" in line:
            status = line.split("DONE (", 1)[1].split(",", 1)[0].split(")", 1)[0]
        if "Elapsed process time" in line and line.rstrip().endswith(")"):
            process = int(line.rstrip()[:-1].rsplit("(", 1)[1])
    return status, time.time() - start, process


def longest_first(jobs, build):
    """Order tasks by the process time of their last run, longest first.

    Tasks without a record keep their place ahead of the others, in the
    order of PROOFS and of each .sby file.
    """
    try:
        with open(os.path.join(build, "times.json")) as handle:
            seconds = json.load(handle)
    except (OSError, ValueError):
        seconds = {}
    unknown = float("inf")
    return sorted(jobs, key=lambda job: -seconds.get(label_of(*job), unknown))


def label_of(name, task):
    return name + ("_" + task if task else "")


def record_times(build, jobs, results):
    path = os.path.join(build, "times.json")
    try:
        with open(path) as handle:
            seconds = json.load(handle)
    except (OSError, ValueError):
        seconds = {}
    for job, (status, wall, process) in zip(jobs, results):
        seconds[label_of(*job)] = process if process is not None else wall
    with open(path, "w") as handle:
        json.dump(seconds, handle, indent=1, sort_keys=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="tasks at a time, by default one per core this process may use")
    args = parser.parse_args()
    os.chdir(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    names = args.names or list(PROOFS)
    failed = passed = 0
    os.makedirs(args.build, exist_ok=True)
    jobs = []
    for name in names:
        if name not in PROOFS:
            print(f"unknown proof {name}")
            return 1
        with open(os.path.join(args.build, name + ".f"), "w") as handle:
            handle.write("\n".join(sources(name)) + "\n")
        for task in tasks(os.path.join("formal", name, name + ".sby")):
            jobs.append((name, task))
    jobs = longest_first(jobs, args.build)
    print(f"formal: {len(jobs)} tasks, {args.jobs} at a time", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run(job[0], job[1], args.build, args.timeout), jobs))
    record_times(args.build, jobs, results)
    for (name, task), (status, seconds, process) in zip(jobs, results):
        label = label_of(name, task)
        if status == "PASS":
            passed += 1
        else:
            failed += 1
        cpu = f"{process:5d} s" if process is not None else "    ? s"
        print(f"{status:8s} {label:32s} {seconds:7.1f} s wall {cpu} process  {args.build}/{label}.log",
              flush=True)
    print(f"formal: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
