#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator."""
import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import PASS_MARK, judge_known, load_known as load_known_failures, load_tests  # noqa: E402

TARGET = 90.0
RTL_DIR = "rtl/"
PLAN = "doc/verification.rst"
PLAN_SECTION = "Cover points"
TOP_FILELIST = "dv/tb/tb.f"
ALL_TESTS = set()

# Every C++ file of a build loads the precompiled header of the whole model,
# over 100 MB for the top-level testbench, which costs about 0.7 s of CPU time
# per file. Ten files of 4,000 statements took 10 s to compile and the same
# code in one file 2.7 s, so files hold 40,000 statements. Larger files were
# not seen to pay: at 120,000 statements the default top-level build took
# 550 s of CPU time to compile against 500 s, measured on a busier machine.
VERILATOR_OPTS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "--timescale", "1ps/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # An initializer in a static block's loop runs once under Verilator and on
    # every pass under the simulator, so the two would disagree
    "-Wwarn-IMPLICITSTATIC", "-Werror-IMPLICITSTATIC",
    "--output-split", "40000", "--output-split-cfuncs", "400",
    "dv/cov/testbench.vlt",
]

# Tests run four to five times faster at -O1 than at -O0, which outweighs the
# longer compile in every build. The default top-level build compiles in 500 s
# of CPU time at -O1 and 393 s at -O0, and top_smoke runs 7 s against 49 s.
# The smallest top-level build, whose five tests run 26 s at -O1 and about
# 115 s at -O0, compiles in 315 s and 225 s, so even there -O0 gains nothing.
#
# The top-level test tasks carry no_inline_task, so none of them is inlined
# into the testbench's initial block. Inlined, they made it one 37 MB coroutine
# that GCC took over 25 minutes on at -O1 and 350 s at -O0. A file over the
# limit below is still compiled at -O0 without the precompiled header, whose
# flags must match the -O1 files.
OPT_FAST = "-O1"
OPT_LARGE = "-O0"
LARGE_FILE_BYTES = 8_000_000

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


# File lists

def expand_filelist(path, seen=None):
    """Flatten a file list, keeping options and nested lists in order."""
    seen = seen or set()
    if path in seen:
        sys.exit(f"{path}: file list includes itself")
    seen = seen | {path}
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//", 1)[0].split("#", 1)[0].strip()
            if not line:
                continue
            parts = shlex.split(line)
            index = 0
            while index < len(parts):
                if parts[index] == "-f":
                    words += expand_filelist(parts[index + 1], seen)
                    index += 2
                else:
                    words.append(parts[index])
                    index += 1
    return words


# Builds

def build_key(test):
    return (test["filelist"], test["top"], tuple(sorted(test["params"])))


def build_name(key, names):
    filelist, top, params = key
    base = top
    if params:
        base += "_" + "_".join(re.sub(r"[^A-Za-z0-9]", "", p).lower() for p in params)
    name = base
    count = 2
    while name in names.values():
        name = f"{base}_{count}"
        count += 1
    return name


def run_logged(cmd, log, timeout):
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              errors="replace", timeout=timeout)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout.decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        output, code = output + "\nwall-clock limit reached\n", -1
    log.append(" ".join(shlex.quote(w) for w in cmd) + "\n" + output)
    return code == 0


def build(key, folder, slots, timeout, estimate):
    filelist, top, params = key
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "build.log")
    start = time.time()
    log = []

    # Compile the C model as C, because the generated makefile would compile it as C++
    sources = []
    objects = []
    with slots.verilate(estimate):
        for word in expand_filelist(filelist):
            if not word.endswith(".c"):
                sources.append(word)
                continue
            obj = os.path.join(os.path.abspath(folder), os.path.basename(word)[:-2] + "_c.o")
            cmd = ["cc", "-O2", "-fPIC", "-std=gnu11", "-c", word, "-o", obj,
                   "-I" + VERILATOR_INCLUDE, "-I" + os.path.join(VERILATOR_INCLUDE, "vltstd")]
            if not run_logged(cmd, log, timeout):
                write_log(log_path, log)
                return False, time.time() - start, log_path
            objects.append(obj)
        flat = os.path.join(folder, "files.f")
        with open(flat, "w") as handle:
            handle.write("\n".join(sources) + "\n")

        # Verilate
        cmd = ["verilator"] + VERILATOR_OPTS + ["--top-module", top, "-f", flat]
        cmd += ["-G" + p for p in params]
        cmd += objects + ["-Mdir", folder, "-o", "sim"]
        ok = run_logged(cmd, log, timeout)

    verilated = time.time()

    # Compile on a share of the slots, so that the next build can verilate or compile beside it
    if ok:
        with slots.compile(estimate) as count:
            make = ["make", "-C", folder, "-f", f"V{top}.mk", "-f", large_file_rules(folder, top),
                    f"-j{count}", "OPT_FAST=" + OPT_FAST]
            ok = share_runtime(folder, top, make, log, timeout)
            ok = ok and run_logged(make, log, timeout)
    write_log(log_path, log)
    ok = ok and os.path.exists(os.path.join(folder, "sim"))
    return ok, (verilated - start, time.time() - verilated), log_path


def large_file_rules(folder, top):
    """Rules that compile the oversized fast files of a build at OPT_LARGE."""
    path = os.path.join(folder, "large_files.mk")
    lines = []
    for name in sorted(os.listdir(folder)):
        if not (name.startswith(f"V{top}") and name.endswith(".cpp")) or "__Slow" in name:
            continue
        if os.path.getsize(os.path.join(folder, name)) < LARGE_FILE_BYTES:
            continue
        target = name[:-4] + ".o"
        lines.append(f"{target}: private override OPT_FAST = {OPT_LARGE}")
        lines.append(f"{target}: private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return os.path.basename(path)


# Verilator's run-time library is compiled with the same flags in every build,
# as every build takes the same options, so each of its objects is compiled
# once and copied into the other builds. A copy is touched, because the
# generated makefile rebuilds an object that is older than the makefile.
runtime_lock = threading.Lock()


def runtime_names(folder, top):
    names = []
    inside = False
    with open(os.path.join(folder, f"V{top}_classes.mk")) as handle:
        for line in handle:
            if line.startswith(("VM_GLOBAL_FAST +=", "VM_GLOBAL_SLOW +=")):
                inside = True
            elif inside and line.strip().rstrip("\\").strip():
                names.append(line.strip().rstrip("\\").strip() + ".o")
            else:
                inside = False
    return names


def share_runtime(folder, top, make, log, timeout):
    shared = os.path.join(os.path.dirname(os.path.abspath(folder)), "runtime")
    os.makedirs(shared, exist_ok=True)
    names = runtime_names(folder, top)
    with runtime_lock:
        missing = [name for name in names if not os.path.exists(os.path.join(shared, name))]
        if missing:
            if not run_logged(make + missing, log, timeout):
                return False
            for name in missing:
                shutil.copy2(os.path.join(folder, name), shared)
    taken = [name for name in names if name not in missing]
    for name in taken:
        target = os.path.join(folder, name)
        shutil.copy2(os.path.join(shared, name), target)
        os.utime(target)
    if taken:
        log.append("run-time library objects taken from " + shared + ": " + " ".join(taken))
    return True


def write_log(path, parts):
    with open(path, "w") as handle:
        handle.write("\n".join(parts))


class Slots:
    """Job slots shared by builds and runs.

    A compile takes half the slots and goes ahead of everything else. Verilating
    takes one slot and goes ahead of test runs, so the next build is ready by
    the time a compile ends. Runs take one slot each. A long run (a test in the
    long group) starts as soon as its build is done, as a verilation would, so
    that it does not end the whole run alone. Of the jobs waiting for the same
    kind of slot, the one with the largest estimate goes first.
    """

    COMPILE, VERILATE, RUN, LONG_RUN = range(4)

    def __init__(self, count):
        self.count = count
        self.compile_share = (count + 1) // 2
        self.free = count
        self.waiting = [0, 0, 0, 0]
        self.estimates = [[], [], [], []]
        self.cond = threading.Condition()

    def _ready(self, kind):
        if kind == Slots.COMPILE:
            return self.free >= self.compile_share
        if self.free < 1:
            return False
        if kind in (Slots.VERILATE, Slots.LONG_RUN):
            return not (self.waiting[Slots.COMPILE] and self.free < self.compile_share + 1)
        return not (self.waiting[Slots.COMPILE] or self.waiting[Slots.VERILATE])

    class Hold:
        def __init__(self, slots, kind, estimate=0):
            self.slots = slots
            self.kind = kind
            self.estimate = estimate
            self.held = 0

        def __enter__(self):
            slots = self.slots
            with slots.cond:
                slots.waiting[self.kind] += 1
                estimates = slots.estimates[self.kind]
                estimates.append(self.estimate)
                slots.cond.wait_for(lambda: slots._ready(self.kind) and self.estimate >= max(estimates))
                estimates.remove(self.estimate)
                slots.waiting[self.kind] -= 1
                self.held = slots.compile_share if self.kind == Slots.COMPILE else 1
                slots.free -= self.held
            return self.held

        def __exit__(self, *exc):
            with self.slots.cond:
                self.slots.free += self.held
                self.slots.cond.notify_all()

    def compile(self, estimate):
        return Slots.Hold(self, Slots.COMPILE, estimate)

    def verilate(self, estimate):
        return Slots.Hold(self, Slots.VERILATE, estimate)

    def run(self, estimate):
        return Slots.Hold(self, Slots.LONG_RUN if estimate[0] else Slots.RUN, estimate)


# Test runs

def run_test(test, folder, out, timeout):
    data = os.path.join(out, test["name"] + ".dat")
    log_path = os.path.join(out, test["name"] + ".log")
    if os.path.exists(data):
        os.remove(data)
    cmd = [os.path.join(folder, "sim"), "+verilator+seed+" + test["seed"],
           "+verilator+coverage+file+" + data]
    # Verilator cannot randomize one module alone, so the whole start state is random.
    if test["randinit"]:
        cmd.append("+verilator+rand+reset+2")
    cmd += test["plusargs"]
    start = time.time()
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              errors="replace", timeout=timeout)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout.decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        output, code = output + "\nwall-clock limit reached\n", -1
    with open(log_path, "w") as handle:
        handle.write(" ".join(shlex.quote(w) for w in cmd) + "\n" + output)
    ok = code == 0 and PASS_MARK in output and os.path.exists(data)
    return ok, time.time() - start, log_path, data, code == 0, "" if ok else output


def test_estimate(test):
    """Relative length of a run: the long group first, then by watchdog limit or item count."""
    long = "long" in test["groups"]
    top = test["filelist"] == TOP_FILELIST
    for arg in test["plusargs"]:
        name, _, value = arg[1:].partition("=")
        if name in ("watchdog", "items") and value.isdigit():
            return (long, top, int(value))
    return (long, top, 200000 if top else 0)


# Coverage data

def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{key}' {count}\n")


def base_module(name):
    """Parameterized copies of a module get a suffix after a double underscore."""
    head, dot, rest = name.partition(".")
    return head.split("__", 1)[0] + dot + rest


def normalize(points):
    """Sum the points of every parameterized copy of a module into one."""
    merged = {}
    for fields, count in points:
        fields = dict(fields)
        fields["f"] = os.path.relpath(fields.get("f", ""), ROOT) if os.path.isabs(fields.get("f", "")) \
            else fields.get("f", "")
        if "page" in fields:
            kind, _, module = fields["page"].partition("/")
            fields["page"] = kind + "/" + base_module(module)
        if "h" in fields:
            fields["h"] = base_module(fields["h"])
        key = tuple(sorted(fields.items()))
        if key in merged:
            merged[key] = (merged[key][0], merged[key][1] + count)
        else:
            merged[key] = (fields, count)
    return list(merged.values())


def point_key(fields):
    return tuple(sorted(fields.items()))


def unit_of(path):
    rest = path[len(RTL_DIR):]
    return rest.split("/", 1)[0] if "/" in rest else "top"


# Tests left out

def load_left_out(path):
    """Test names, each after a comment that gives its reason or with the reason on its own line."""
    names = set()
    if not os.path.exists(path):
        return names
    reason = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            name, hash_mark, comment = line.partition("#")
            name = name.strip()
            if not name:
                reason = reason or bool(comment.strip())
                if not line.strip():
                    reason = False
                continue
            if not (reason or comment.strip()):
                sys.exit(f"{path}:{number}: {name} is listed without a reason")
            names.add(name)
            reason = False
    return names


# Parameter sets of the top-level testbench

def param_set(params):
    return frozenset(params)


def load_corners(path):
    """Each line is a set of PARAM=VALUE words followed by the reason for building it."""
    corners = set()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            params = [w for w in words if re.fullmatch(r"[A-Z_][A-Z0-9_]*=\S+", w)]
            reason = words[len(params):]
            if not params or words[:len(params)] != params or not reason:
                sys.exit(f"{path}:{number}: a parameter set needs PARAM=VALUE words and then a reason")
            corners.add(param_set(params))
    return corners


# Exclusions

class Exclusion:
    def __init__(self, selector, reason, where):
        self.where = where
        self.reason = reason
        self.hits = 0
        self.lines = None
        self.text = None
        path, colon, rest = selector.partition(":")
        self.glob = path
        if colon:
            if re.fullmatch(r"\d+(-\d+)?", rest):
                first, _, last = rest.partition("-")
                self.lines = (int(first), int(last or first))
            else:
                self.text = rest

    def matches(self, fields, source_line):
        if not fnmatch.fnmatch(fields.get("f", ""), self.glob):
            return False
        line = int(fields.get("l", "0"))
        if self.lines:
            return self.lines[0] <= line <= self.lines[1]
        if self.text:
            return self.text in source_line(fields["f"], line)
        return True


def load_exclusions(path):
    """Each line is a selector then its reason: a file glob, glob:N, glob:N-M or glob:"text"."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r'([^\s:"]+)(?::(\d+(?:-\d+)?|"[^"]+"))?\s+(.*)$', line)
            if not match or not match.group(3).strip():
                sys.exit(f"{path}:{number}: an exclusion needs a selector and a written reason")
            selector = match.group(1)
            if match.group(2):
                selector += ":" + match.group(2).strip('"')
            exclusions.append(Exclusion(selector, match.group(3).strip(), f"{path}:{number}"))
    return exclusions


source_cache = {}


def source_line(path, number):
    if path not in source_cache:
        try:
            with open(path, errors="replace") as handle:
                source_cache[path] = handle.read().split("\n")
        except OSError:
            source_cache[path] = []
    lines = source_cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


# Summary through verilator_coverage

def summarize(path):
    proc = subprocess.run(["verilator_coverage", path], stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    figures = {}
    for line in proc.stdout.splitlines():
        match = re.match(r"\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)", line)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    if proc.returncode or set(figures) != {"line", "branch"}:
        sys.exit(f"verilator_coverage gave no line and branch summary for {path}:\n{proc.stdout}")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Cover points of the test plan

def plan_cover_points(path):
    """Rows of the tables under the plan's cover point heading, as (cover point, test) pairs.

    A row whose last column is empty continues the row above, as the plan wraps long names.
    """
    try:
        with open(path) as handle:
            lines = handle.read().split("\n")
    except OSError:
        return None
    underline = re.compile(r"([-=~^*+#])\1+$")
    rule = re.compile(r"=+( +=+)+ *$")

    def heading(index):
        return (index + 1 < len(lines) and lines[index].strip() and not rule.match(lines[index])
                and underline.match(lines[index + 1].strip()) is not None
                and len(lines[index + 1].strip()) >= len(lines[index].strip()))

    start = next((i + 2 for i in range(len(lines)) if lines[i].strip() == PLAN_SECTION and heading(i)), None)
    if start is None:
        return None
    rows = []
    rules = 0
    split = 0
    for index in range(start, len(lines)):
        line = lines[index]
        if heading(index):
            break
        if rule.match(line):
            rules = rules % 3 + 1
            split = line.index(" ")
        elif rules == 2 and line.strip():
            name = line[:split].strip().strip("`")
            test = line[split:].strip()
            if rows and not test:
                rows[-1][0] += " " + name
            else:
                rows.append([name, test])
    return rows


def plan_status(name, where, tests, results, user_points):
    """A cover point is met by a passing test that checks it, or by a hit in the data."""
    names = {t["name"] for t in tests}
    listed = [word for word in re.findall(r"[A-Za-z0-9_]+", where) if word in ALL_TESTS]
    if listed:
        missing = [word for word in listed if word not in names]
        failing = [word for word in listed if word in results and not results[word][0]]
        if missing:
            return False, "test not in this run: " + " ".join(missing)
        if failing:
            return False, "test failed: " + " ".join(failing)
        return True, "checked by " + " ".join(listed)
    if where.startswith("every test"):
        # a known failure is reported on its own and left out here
        ran = [t["name"] for t in tests
               if t["filelist"] == TOP_FILELIST and t["name"] in results and not results[t["name"]][4]]
        if ran and all(results[name][0] for name in ran):
            return True, f"checked by every top-level test ({len(ran)} passed)"
        return False, "not every top-level test passed"
    hits = [count for fields, count in user_points
            if fields.get("h") == name or fields.get("h", "").split(".", 1)[-1] == name]
    if hits:
        return all(hits), f"{sum(1 for c in hits if c)} of {len(hits)} hit in the data"
    return False, "no test or cover property for it"


# Main

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="tests or groups to run")
    parser.add_argument("--skip", action="append", default=[], help="tests or groups to leave out")
    parser.add_argument("--param-builds", choices=["none", "top", "all"], default="top",
                        help="which testbenches also run the tests that override parameters")
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--jobs", type=int, default=0,
                        help="job slots, at most the cores this process may run on (the default)")
    parser.add_argument("--timeout", type=int, default=2400, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds per build")
    parser.add_argument("--corners", default="dv/cov/corners.txt",
                        help="parameter sets of the top-level testbench that are built")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.txt")
    parser.add_argument("--known", nargs="+",
                        default=["dv/cov/known_failures.list", "dv/known_failures.list"],
                        help="known failures: those of the coverage build and those of every build")
    parser.add_argument("--left-out", default="dv/cov/left_out.list",
                        help="tests left out of the run, each with its reason; empty for none")
    parser.add_argument("--list", action="store_true",
                        help="print the builds and their tests, build and run nothing")
    args = parser.parse_args()
    os.chdir(ROOT)
    os.makedirs(args.build, exist_ok=True)
    shutil.rmtree(os.path.join(args.build, "runtime"), ignore_errors=True)
    started = time.time()

    ALL_TESTS.update(t["name"] for t in load_tests(ROOT, []))
    tests = load_tests(ROOT, args.names)
    skip = set(args.skip)
    if args.left_out:
        if not os.path.exists(args.left_out):
            sys.exit(f"{args.left_out}: not found")
        left_out_list = load_left_out(args.left_out)
        missing = sorted(left_out_list - ALL_TESTS)
        if missing:
            sys.exit(f"{args.left_out}: no such tests: {' '.join(missing)}")
        skip |= left_out_list
    tests = [t for t in tests if t["name"] not in skip and not (t["groups"] & skip)]
    if args.param_builds != "all":
        left_out = [t["name"] for t in tests
                    if t["params"] and (args.param_builds == "none" or t["filelist"] != TOP_FILELIST)]
        tests = [t for t in tests if t["name"] not in left_out]
        if left_out:
            say("left out, parameters overridden: " + " ".join(left_out))
    if args.param_builds == "top":
        corners = load_corners(args.corners)
        left_out = [t["name"] for t in tests if t["params"] and param_set(t["params"]) not in corners]
        tests = [t for t in tests if t["name"] not in left_out]
        if left_out:
            say("left out, parameter set not built for coverage: " + " ".join(left_out))
    if not tests:
        print("no tests selected")
        return 1
    known = {}
    for path in args.known:
        for name, tags in load_known_failures(path).items():
            known.setdefault(name, set()).update(tags)
    exclusions = load_exclusions(args.exclusions)

    # One build per file list, top and parameter set
    groups = {}
    for test in tests:
        groups.setdefault(build_key(test), []).append(test)
    names = {}
    for key in groups:
        names[key] = build_name(key, names)
    cores = len(os.sched_getaffinity(0))
    jobs = min(args.jobs, cores) if args.jobs > 0 else cores
    say(f"coverage: {len(tests)} tests on {len(groups)} builds, {jobs} jobs on {cores} cores")
    if args.list:
        for key in groups:
            say(f"{names[key]}: " + " ".join(t["name"] for t in groups[key]))
        return 0

    # Builds and runs share the job slots, and a build's tests start as soon as it is done
    results = {}
    build_results = {}
    out = os.path.join(args.build, "runs")
    os.makedirs(out, exist_ok=True)
    slots = Slots(jobs)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=len(groups) + len(tests))
    pending = []
    pending_lock = threading.Lock()
    # The top-level testbench takes far longer to build than any unit, so its
    # builds go first, the one with the most tests and then the largest sizes first
    def build_estimate(key):
        sizes = sum(int(p.split("=", 1)[1]) for p in key[2] if p.split("=", 1)[1].isdigit())
        return (key[0] == TOP_FILELIST, len(groups[key]), sizes)

    def start_build(key):
        folder = os.path.join(args.build, names[key])
        ok, seconds, log_path = build(key, folder, slots, args.build_timeout, build_estimate(key))
        build_results[key] = (ok, seconds, log_path)
        say(f"{'BUILT' if ok else 'BUILD FAILED':20s} {names[key]:40s} {sum(seconds):7.1f} s  "
            f"(verilate {seconds[0]:.0f} s, compile {seconds[1]:.0f} s, {len(groups[key])} tests)  {log_path}")
        if ok:
            with pending_lock:
                for test in groups[key]:
                    pending.append(pool.submit(start_test, test, folder))

    def start_test(test, folder):
        with slots.run(test_estimate(test)):
            ok, seconds, log_path, data, clean, output = run_test(test, folder, out, args.timeout)
        listed, note = False, ""
        if not ok and test["name"] in known:
            listed, note = judge_known(output, clean, known[test["name"]])
        results[test["name"]] = (ok, seconds, log_path, data, listed)
        state = "PASS" if ok else ("FAIL (known issue)" if listed else "FAIL")
        say(f"{state:20s} {test['name']:40s} {seconds:7.1f} s  {log_path}"
            + (f"\n{'':20s} listed, but {note}" if note else ""))

    with pending_lock:
        for key in sorted(groups, key=build_estimate, reverse=True):
            pending.append(pool.submit(start_build, key))
    while True:
        with pending_lock:
            waiting = [f for f in pending if not f.done()]
        if not waiting:
            break
        concurrent.futures.wait(waiting)
    for future in pending:
        future.result()
    pool.shutdown()

    # Pass and fail
    failed_builds = [names[k] for k, r in build_results.items() if not r[0]]
    failed = [t["name"] for t in tests if t["name"] in results and not results[t["name"]][0]
              and not results[t["name"]][4]]
    expected = [t["name"] for t in tests if t["name"] in results and not results[t["name"]][0]
                and results[t["name"]][4]]
    not_run = [t["name"] for t in tests if t["name"] not in results]
    data_files = [results[t["name"]][3] for t in tests if t["name"] in results and results[t["name"]][0]]
    if not data_files:
        print("coverage: no test passed, so there is no coverage data")
        return 1

    # Merge
    merged = os.path.join(args.build, "merged.dat")
    proc = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode:
        print(proc.stdout)
        print("coverage: merging the data failed")
        return 1
    points = normalize(read_points(merged))

    # The same merge over the default parameters alone, to show what the other builds add
    default_files = [results[t["name"]][3] for t in tests
                     if t["name"] in results and results[t["name"]][0] and not t["params"]]
    default_hits = None
    if default_files and len(default_files) < len(data_files):
        default_merged = os.path.join(args.build, "merged_default.dat")
        proc = subprocess.run(["verilator_coverage", "--write", default_merged] + default_files,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if proc.returncode:
            print(proc.stdout)
            print("coverage: merging the data of the default parameters failed")
            return 1
        default_hits = {point_key(fields): count for fields, count in normalize(read_points(default_merged))}

    # RTL points, exclusions applied
    units = {}
    excluded = 0
    user_points = []
    for fields, count in points:
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            user_points.append((fields, count))
            continue
        if kind not in ("line", "branch") or not fields.get("f", "").startswith(RTL_DIR):
            continue
        rule = next((e for e in exclusions if e.matches(fields, source_line)), None)
        if rule:
            rule.hits += 1
            excluded += 1
            continue
        units.setdefault(unit_of(fields["f"]), []).append((fields, count))
    stale = [e for e in exclusions if not e.hits]

    # Per unit and total, counted by verilator_coverage
    folder = os.path.join(args.build, "units")
    os.makedirs(folder, exist_ok=True)
    rows = []
    for unit in sorted(units):
        path = os.path.join(folder, unit + ".dat")
        write_points(path, units[unit])
        rows.append((unit, summarize(path)))
    total_path = os.path.join(args.build, "rtl.dat")
    write_points(total_path, [p for unit in sorted(units) for p in units[unit]])
    total = summarize(total_path)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.build, "annotate"), total_path],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)

    report = []
    report.append(f"{'unit':10s} {'lines':>16s} {'':>7s} {'branches':>16s} {'':>7s}")
    low = []
    for unit, figures in rows + [("total", total)]:
        line_pct = percent(*figures["line"])
        branch_pct = percent(*figures["branch"])
        mark = ""
        if line_pct < TARGET or branch_pct < TARGET:
            mark = "  below target"
            if unit != "total":
                low.append(unit)
        report.append(f"{unit:10s} {figures['line'][0]:7d} / {figures['line'][1]:6d} {line_pct:6.1f}% "
                      f"{figures['branch'][0]:7d} / {figures['branch'][1]:6d} {branch_pct:6.1f}%{mark}")
    report.append(f"excluded points: {excluded}")
    if default_hits is not None:
        counted = [p for unit in units.values() for p in unit]
        only_built = sum(1 for fields, _ in counted if point_key(fields) not in default_hits)
        only_hit = sum(1 for fields, count in counted if count and not default_hits.get(point_key(fields)))
        report.append(f"points that only builds with other parameters have: {only_built}, "
                      f"points hit only in those builds: {only_hit}")

    # Cover points
    report.append("")
    report.append("cover points in the coverage data:")
    for fields, count in sorted(user_points, key=lambda p: (p[0].get("f", ""), p[0].get("h", ""))):
        report.append(f"  {count:9d}  {fields.get('h', '?'):60s} {fields.get('f', '')}:{fields.get('l', '')}")
    if not user_points:
        report.append("  none")
    plan = plan_cover_points(PLAN)
    plan_missing = []
    if plan is None:
        report.append(f"the test plan has no '{PLAN_SECTION}' section, so its cover points cannot be checked")
    else:
        report.append(f"cover points of the test plan ({len(plan)}):")
        for name, where in plan:
            met, state = plan_status(name, where, tests, results, user_points)
            if not met:
                plan_missing.append(name)
            report.append(f"  {'met' if met else 'NOT MET':8s} {name}: {state}")

    # Verdict
    report.append("")
    problems = []
    if failed_builds:
        problems.append("builds failed: " + " ".join(failed_builds))
    if failed:
        problems.append("tests failed: " + " ".join(failed))
    if not_run:
        problems.append("tests not run: " + " ".join(not_run))
    if expected:
        report.append("known issues, failed as expected and left out of the data: " + " ".join(expected))
    for rule in stale:
        report.append(f"exclusion matches nothing in this run: {rule.where}")
    for kind in ("line", "branch"):
        if percent(*total[kind]) < TARGET:
            problems.append(f"total {kind} coverage {percent(*total[kind]):.1f}% is below {TARGET:.0f}%")
    if plan is None:
        problems.append("test plan cover points not found")
    elif plan_missing:
        problems.append(f"test plan cover points not met: {len(plan_missing)}")
    if low:
        report.append("units below target: " + " ".join(low))
    report += problems
    report.append(f"coverage: {len(data_files)} tests merged, {time.time() - started:.0f} s, "
                  + ("FAILED" if problems else "PASSED"))
    text = "\n".join(report)
    print(text)
    with open(os.path.join(args.build, "summary.txt"), "w") as handle:
        handle.write(text + "\n")
    return 1 if problems else 0


ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def verilator_include():
    proc = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], stdout=subprocess.PIPE, text=True)
    root = proc.stdout.strip()
    if proc.returncode or not root:
        sys.exit("coverage: verilator is not installed")
    return os.path.join(root, "include")


if __name__ == "__main__":
    VERILATOR_INCLUDE = verilator_include()
    sys.exit(main())
