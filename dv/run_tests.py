#!/usr/bin/env python3
"""Run the self-checking tests listed in dv/**/tests.list and formal/**/tests.list."""
import argparse
import concurrent.futures
import glob
import os
import shlex
import subprocess
import sys
import time

PASS_MARK = "TEST PASSED"


def load_tests(root, names):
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
    return tests


def command(test):
    cmd = shlex.split(os.environ["SIM_CMD"])
    cmd += ["-f", test["filelist"], os.environ["SIM_TOP_OPT"], test["top"],
            os.environ["SIM_SEED_OPT"], test["seed"]]
    for param in test["params"]:
        cmd.append(os.environ["SIM_PARAM_OPT"] + param)
    if test["randinit"]:
        cmd += shlex.split(os.environ["SIM_RANDINIT_OPT"].format(seed=test["seed"],
                                                                  dut=test["randinit"]))
    cmd += test["plusargs"]
    return cmd


def run(test, build, timeout):
    log_path = os.path.join(build, test["name"] + ".log")
    start = time.time()
    try:
        proc = subprocess.run(command(test), stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout, text=True, errors="replace")
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        output, code = output + "\nwall-clock limit reached\n", -1
    with open(log_path, "w") as handle:
        handle.write(" ".join(shlex.quote(w) for w in command(test)) + "\n" + output)
    ok = code == 0 and PASS_MARK in output
    return ok, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    os.chdir(root)
    os.makedirs(args.build, exist_ok=True)
    known = set()
    if os.path.exists(args.known):
        with open(args.known) as handle:
            known = {line.split("#", 1)[0].strip() for line in handle} - {""}
    tests = load_tests(root, args.names)
    if not tests:
        print("no tests selected")
        return 1
    if "SIM_CMD" not in os.environ:
        print("the simulator command is not set: run the tests through make")
        return 1
    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, test, args.build, args.timeout) for test in tests]
        results = [future.result() for future in futures]
    for test, (ok, seconds, log_path) in zip(tests, results):
        if ok:
            passed += 1
            state = "PASS"
        elif test["name"] in known:
            expected += 1
            state = "FAIL (known issue)"
        else:
            failed += 1
            state = "FAIL"
        print(f"{state:20s} {test['name']:40s} {seconds:7.1f} s  {log_path}", flush=True)
    if expected:
        print(f"known issues: {expected} listed tests failed as expected ({args.known})")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
