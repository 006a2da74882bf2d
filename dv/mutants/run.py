#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

These are deliberate test bugs: each row changes one RTL line in a copy under
the build folder, never in the tree itself. A mutant is killed when its test
fails. A row whose test is a Yosys script under equiv/ is proved equivalent
when that script exits cleanly on the tree and the mutated copy, and counts
as a survivor otherwise. A mutant that does not elaborate is reported as not
built and is no kill. Only rows whose unit is listed in enabled_units.txt run.
"""
import argparse
import concurrent.futures
import csv
import os
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for item in ("rtl", "dv", "tools", "Makefile"):
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(dest, item))
        else:
            shutil.copy(source, os.path.join(dest, item))


def apply(dest, row):
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        return False
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def elaborates(dest, test_filelist, top):
    cmd = shlex.split(os.environ["SIM_ELAB_CMD"]) + ["-f", test_filelist,
                                                      os.environ["SIM_TOP_OPT"], top]
    return subprocess.run(cmd, cwd=dest, stdout=subprocess.DEVNULL,
                          stderr=subprocess.DEVNULL).returncode == 0


def test_line(name):
    import glob
    for path in glob.glob(os.path.join(ROOT, "dv", "**", "tests.list"), recursive=True):
        with open(path) as handle:
            for line in handle:
                words = shlex.split(line.split("#", 1)[0])
                if words and words[0] == name:
                    return words
    return None


def prove(dest, row):
    script = os.path.join(ROOT, "dv", "mutants", row["test"])
    with open(script) as handle:
        text = handle.read()
    text = (text.replace("@GOLD@", ROOT).replace("@GATE@", os.path.abspath(dest))
            .replace("@EQUIV@", os.path.dirname(script)))
    proof = os.path.join(dest, "proof.ys")
    with open(proof, "w") as handle:
        handle.write(text)
    log = os.path.join(dest, "proof.log")
    result = subprocess.run(["yosys", "-q", "-l", log, proof], cwd=dest,
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return result.returncode == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.csv"))
    parser.add_argument("--enabled", default=os.path.join(ROOT, "dv/mutants/enabled_units.txt"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants"))
    parser.add_argument("--jobs", type=int, default=0, help="default: the cores present")
    parser.add_argument("--times", default=os.path.join(ROOT, "build/test/times.txt"),
                        help="run times of the tests from make test, to start the longest first")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    with open(args.enabled) as handle:
        enabled = {line.split("#", 1)[0].strip() for line in handle} - {""}
    with open(args.table) as handle:
        rows = list(csv.DictReader(handle))
    rows = [r for r in rows if r["unit"] in enabled and (not args.ids or r["id"] in args.ids)]
    # The longest jobs start first: the proofs, then the tests by their time in
    # the last make test (top-level tests before unit tests where none is known).
    # A test's time here adds the build of the mutated testbench to its run.
    times = {}
    if os.path.exists(args.times):
        with open(args.times) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    try:
                        times[words[0]] = float(words[1])
                    except ValueError:
                        pass

    def weight(row):
        if row["test"].endswith(".ys"):
            return (0, 0.0)
        words = test_line(row["test"])
        build = 20.0 if words and words[2] == "tb_top" else 2.0
        return (1, -(build + times.get(row["test"], 0.0)))

    # Every row runs in make check, so its test must be one that make check runs
    def regress_only(row):
        words = test_line(row["test"]) or []
        return any(w.startswith("group=") and "regress" in w[6:].split(",") for w in words)

    regress = [r["id"] for r in rows if regress_only(r)]
    if regress:
        print("mutants: rows name tests that only make regress runs: " + " ".join(regress))
        return 1

    rows.sort(key=weight)
    if args.jobs <= 0:
        try:
            args.jobs = len(os.sched_getaffinity(0))
        except AttributeError:
            args.jobs = os.cpu_count() or 1
    if not rows:
        print("no mutants selected")
        return 1

    def one(row):
        dest = os.path.abspath(os.path.join(args.build, row["id"]))
        copy_tree(dest)
        if row["test"].endswith(".ys"):
            if not os.path.exists(os.path.join(ROOT, "dv", "mutants", row["test"])):
                return "missing", f"proof {row['test']!r} not found"
            if not apply(dest, row):
                return "unbuilt", "line gone, row must leave the table"
            if prove(dest, row):
                shutil.rmtree(dest, ignore_errors=True)
                return "proved", "proved equivalent"
            return "survived", f"SURVIVED, proof did not close (see {dest}/proof.log)"
        words = test_line(row["test"])
        if words is None:
            return "missing", f"test {row['test']!r} not found"
        if not apply(dest, row):
            return "unbuilt", "line gone, row must leave the table"
        if not elaborates(dest, words[1], words[2]):
            return "unbuilt", "does not build, row must leave the table"
        result = subprocess.run([sys.executable, "dv/run_tests.py", "--build",
                                 os.path.join(dest, "build"), "--known", "/dev/null",
                                 "--jobs", "1", row["test"]], cwd=dest,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        shutil.rmtree(dest, ignore_errors=True)
        if result.returncode != 0:
            return "killed", "killed"
        if row.get("waiver"):
            return "waived", f"survived, waived: {row['waiver']}"
        return "survived", "SURVIVED"

    counts = {"killed": 0, "proved": 0, "survived": 0, "waived": 0, "unbuilt": 0, "missing": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, rows))
    for row, (state, text) in zip(rows, results):
        counts[state] += 1
        print(f"{row['id']} {row['unit']:5s} {row['file']}:{row['line']} {row['test']}: {text}")
    killed, proved = counts["killed"], counts["proved"]
    survived, waived = counts["survived"], counts["waived"]
    unbuilt = counts["unbuilt"] + counts["missing"]
    print(f"mutants: {killed} killed, {proved} proved, {survived} survived, {waived} waived, "
          f"{unbuilt} not built")
    if waived > 2:
        print("more than two waivers")
    return 1 if survived or unbuilt or waived > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
