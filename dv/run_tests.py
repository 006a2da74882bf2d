#!/usr/bin/env python3
"""Run the self-checking tests listed in dv/**/tests.list and formal/**/tests.list."""
import argparse
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

PASS_MARK = "TEST PASSED"
FAIL_MARK = "TEST FAILED"

# Lines of the top-level testbench: a failure of a tagged check, and the
# summary that holds its count of errors
TAGGED_ERROR = re.compile(r"^ERROR \[([^\]\s]+)\] cycle \d+: ", re.MULTILINE)
SUMMARY = re.compile(r"^frames in \d+, copies expected \d+, checks \d+, errors (\d+)$", re.MULTILINE)


def load_known(path):
    """Known failures: a test, the tags of the checks it may fail, and the reason after a #."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words, _, reason = line.partition("#")
            words = words.split()
            if not words:
                continue
            if len(words) < 2 or not reason.strip():
                sys.exit(f"{path}:{number}: a known failure needs a test, the tags it may fail with "
                         "and a reason")
            known.setdefault(words[0], set()).update(words[1:])
    return known


def judge_known(output, clean_exit, tags):
    """Whether a failed run failed only in the tagged checks of its list entry.

    The run must have ended with exit status 0, so that no untagged check, no
    bound checker's assertion and no fatal error fired, and the testbench must
    have reached its summary and fail mark. Every error it counted must stand
    on a tagged line, and every tag must be one the list names. Returns the
    verdict and, for a run that fails the rule, what broke it.
    """
    if not clean_exit:
        return False, "the run did not end with status 0 (an untagged check, an assertion, a crash or the time limit)"
    counts = SUMMARY.findall(output)
    if len(counts) != 1 or FAIL_MARK not in output:
        return False, "no summary and fail mark of the testbench"
    found = TAGGED_ERROR.findall(output)
    if not found or int(counts[0]) != len(found):
        return False, f"{counts[0]} errors counted, {len(found)} on tagged lines"
    unlisted = sorted(set(found) - tags)
    if unlisted:
        return False, "failed checks not listed: " + " ".join(unlisted)
    return True, ""


def load_tests(root, names, skip=()):
    tests = []
    lists = glob.glob(os.path.join(root, "dv", "**", "tests.list"), recursive=True)
    lists += glob.glob(os.path.join(root, "formal", "**", "tests.list"), recursive=True)
    for path in sorted(lists):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = shlex.split(line)
                if len(words) < 4:
                    sys.exit(f"{path}: malformed line: {line}")
                test = {"name": words[0], "filelist": words[1], "top": words[2],
                        "seed": words[3], "params": [], "plusargs": [], "randinit": None,
                        "groups": set()}
                for word in words[4:]:
                    if word.startswith("+"):
                        test["plusargs"].append(word)
                    elif word.startswith("-G"):
                        test["params"].append(word[2:])
                    elif word.startswith("randinit="):
                        test["randinit"] = word.split("=", 1)[1]
                    elif word.startswith("group="):
                        test["groups"].update(word.split("=", 1)[1].split(","))
                    else:
                        sys.exit(f"{path}: unknown option {word}")
                tests.append(test)
    if names:
        tests = [t for t in tests if t["name"] in names or t["groups"] & set(names)]
    if skip:
        tests = [t for t in tests if t["name"] not in skip and not t["groups"] & set(skip)]
    return tests


def sim_args(test):
    """The simulator's arguments of one test, without the simulator command."""
    args = ["-f", test["filelist"], os.environ["SIM_TOP_OPT"], test["top"],
            os.environ["SIM_SEED_OPT"], test["seed"]]
    for param in test["params"]:
        args.append(os.environ["SIM_PARAM_OPT"] + param)
    if test["randinit"]:
        args += shlex.split(os.environ["SIM_RANDINIT_OPT"].format(seed=test["seed"],
                                                                   dut=test["randinit"]))
    args += test["plusargs"]
    return args


def row_args(test):
    """The arguments of a test's row in the batch: the options of every row first."""
    return shlex.split(os.environ.get("SIM_BATCH_ROW_OPTS", "")) + sim_args(test)


def command(test):
    """The command that runs one test alone as its batch row runs it."""
    return shlex.split(os.environ["SIM_CMD"]) + row_args(test)


# Scheduling: the longest tests start first. A test's time is taken from the
# last run in the same build folder; a test that has none is estimated from
# its watchdog, because every long test raises its watchdog.
TIMES = "times.txt"


def load_times(build):
    times = {}
    path = os.path.join(build, TIMES)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    try:
                        times[words[0]] = float(words[1])
                    except ValueError:
                        pass
    return times


def estimate(test, times):
    if test["name"] in times:
        return times[test["name"]]
    seconds = 20.0 if test["top"] == "tb_top" else 5.0
    for word in test["plusargs"]:
        if word.startswith("+watchdog="):
            try:
                seconds += int(word.split("=", 1)[1]) / 10000.0
            except ValueError:
                pass
    if "long" in test["groups"]:
        seconds *= 2
    return seconds


def save_times(build, tests, results):
    times = load_times(build)
    for test, (_, _, _, seconds, _) in zip(tests, results):
        if seconds is not None:
            times[test["name"]] = seconds
    with open(os.path.join(build, TIMES), "w") as handle:
        for name in sorted(times):
            handle.write(f"{name} {times[name]:.1f}\n")


def row_seconds(paths):
    """Run time of each row: from the creation of its output to its last write."""
    seconds = [None] * len(paths)
    present = [(i, p) for i, p in enumerate(paths) if os.path.exists(p)]
    if not present:
        return seconds
    try:
        out = subprocess.run(["stat", "-c", "%W %Y"] + [p for _, p in present],
                             stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, text=True).stdout
    except OSError:
        return seconds
    for (index, _), line in zip(present, out.splitlines()):
        born, modified = (int(w) for w in line.split())
        if born > 0:
            seconds[index] = float(modified - born)
    return seconds


def run_batch(tests, build, timeout, jobs):
    """Run every test as one row of the simulator's batch mode.

    The batch compiles each source set (file list, top, parameters and two-state
    start) once and runs every row of it from that build, up to jobs rows and
    compiles at a time, in the order of the rows. A row passes, as a test run
    alone did, only if the simulator exits with status 0 within the wall-clock
    limit and its output holds the pass mark.
    """
    folder = os.path.join(build, "batch")
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    lanes = os.path.join(build, "batch.rows")
    with open(lanes, "w") as handle:
        for test in tests:
            args = row_args(test)
            if any(not w or any(c.isspace() for c in w) for w in args):
                sys.exit(f"{test['name']}: an argument holds white space")
            handle.write(" ".join(args) + "\n")
    cmd = shlex.split(os.environ["SIM_BATCH_CMD"]) + [
        os.environ["SIM_BATCH_ROWS_OPT"], lanes, os.environ["SIM_BATCH_OUT_OPT"], folder,
        os.environ["SIM_BATCH_JOBS_OPT"], str(jobs),
        os.environ["SIM_BATCH_TIMEOUT_OPT"], str(timeout),
        os.environ["SIM_BATCH_COMPILE_TIMEOUT_OPT"], str(timeout)]
    # A guard over the whole batch, far above what the rows' own limits allow
    guard = timeout * (2 + (len(tests) + jobs - 1) // jobs) + 600
    start = time.time()
    note = ""
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              errors="replace", timeout=guard)
        batch_output = proc.stdout
    except subprocess.TimeoutExpired as exc:
        batch_output = exc.stdout or ""
        if isinstance(batch_output, bytes):
            batch_output = batch_output.decode(errors="replace")
        note = "\nwall-clock limit of the batch reached\n"
    with open(os.path.join(build, "batch.log"), "w") as handle:
        handle.write(" ".join(shlex.quote(w) for w in cmd) + "\n" + batch_output + note)
    records = {}
    records_path = os.path.join(folder, "records.txt")
    if os.path.exists(records_path):
        with open(records_path) as handle:
            for line in handle:
                index, _, record = line.strip().partition(" ")
                if index.isdigit():
                    records[int(index)] = record
    rows = [os.path.join(folder, "rows", str(i)) for i in range(len(tests))]
    seconds = row_seconds([os.path.join(r, "stdout") for r in rows])
    results = []
    for index, test in enumerate(tests):
        parts = []
        for stream in ("stdout", "stderr"):
            path = os.path.join(rows[index], stream)
            if os.path.exists(path):
                with open(path, errors="replace") as handle:
                    parts.append(handle.read())
        output = "".join(parts)
        record = records.get(index, "no record" + (" (batch limit reached)" if note else ""))
        if record == "V NONE timeout":
            output += "\nwall-clock limit reached\n"
        log_path = os.path.join(build, test["name"] + ".log")
        with open(log_path, "w") as handle:
            handle.write(" ".join(shlex.quote(w) for w in command(test)) + "\n" + output +
                         f"\nbatch row {index}: {record}\n")
        clean = record == "V EXIT status=0"
        ok = clean and PASS_MARK in output
        results.append((ok, clean, "" if ok else output, seconds[index], log_path))
    return results, time.time() - start


def build_key(test):
    """The source set of a test: the batch builds each one once."""
    return (test["filelist"], test["top"], tuple(test["params"]), test["randinit"] or "")


def list_tests(tests):
    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), []).append(test["name"])
    for (filelist, top, params, randinit), names in sorted(builds.items()):
        start = f" randinit={randinit}" if randinit else ""
        print(f"{top} {' '.join(params)}{start}: {' '.join(names)}")
    top = [key for key in builds if key[1] == "tb_top"]
    print(f"tests: {len(tests)} on {len(builds)} builds, of them "
          f"{sum(len(builds[k]) for k in top)} top-level tests on {len(top)} builds")
    return 0


def cores():
    """Cores this process may run on: the affinity mask, as taskset sets it."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="tests or groups to run, default all")
    parser.add_argument("--skip", action="append", default=[], help="tests or groups to leave out")
    parser.add_argument("--list", action="store_true",
                        help="print the selected tests and their builds, run nothing")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=2400,
                        help="wall-clock seconds a row, its wait for a build included")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--jobs", type=int, default=0, help="default: the cores present")
    args = parser.parse_args()
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    os.chdir(root)
    os.makedirs(args.build, exist_ok=True)
    jobs = args.jobs if args.jobs > 0 else cores()
    known = load_known(args.known)
    tests = load_tests(root, args.names, args.skip)
    if not tests:
        print("no tests selected")
        return 1
    if args.list:
        return list_tests(tests)
    for variable in ("SIM_CMD", "SIM_BATCH_CMD"):
        if variable not in os.environ:
            print(f"{variable} is not set: run the tests through make")
            return 1
    times = load_times(args.build)
    order = sorted(range(len(tests)), key=lambda i: -estimate(tests[i], times))
    ordered = [tests[i] for i in order]
    ordered_results, wall = run_batch(ordered, args.build, args.timeout, jobs)
    save_times(args.build, ordered, ordered_results)
    results = [None] * len(tests)
    for position, index in enumerate(order):
        results[index] = ordered_results[position]
    passed = failed = expected = 0
    for test, (ok, clean, output, seconds, log_path) in zip(tests, results):
        note = ""
        if ok:
            passed += 1
            state = "PASS"
        else:
            listed, note = judge_known(output, clean, known[test["name"]]) \
                if test["name"] in known else (False, "")
            if listed:
                expected += 1
                state = "FAIL (known issue)"
            else:
                failed += 1
                state = "FAIL"
        shown = f"{seconds:7.1f} s" if seconds is not None else "      ? s"
        print(f"{state:20s} {test['name']:40s} {shown}  {log_path}", flush=True)
        if note:
            print(f"{'':20s} listed, but {note}", flush=True)
    if expected:
        print(f"known issues: {expected} listed tests failed as expected ({args.known})")
    print(f"test: {passed} passed, {failed} failed, {wall:.0f} s with {jobs} jobs")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
