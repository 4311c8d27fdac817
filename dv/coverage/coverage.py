#!/usr/bin/env python3
# Line and branch coverage of the small build
import os
import re
import subprocess
import sys
import time

TARGET_LINES = 90.0
TARGET_BRANCHES = 90.0

# Exit codes: below target, and coverage not measured at all
EXIT_SHORTFALL = 1
EXIT_NOT_MEASURED = 2

# Checkers left out of the coverage builds only. The simulator still runs them in make test.
SKIPPED_CHECKERS = {
    "mr_regs_chk.sv": "Verilator 5.052 stops with an internal error on $past of an "
    "unpacked array port element (a_counter_step)",
}

# Random initial values come from --x-initial unique and the run's +verilator+rand+reset, so the
# random-state tests stay meaningful. Modules are not inlined, so the engines of a multi-engine
# bench share one copy of the design's code. No trace support is built.
#
# The split files are joined into 24 groups. Each compile spends about a second of processor time
# reading the precompiled header, which made up most of a build of 540 small files.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "--x-assign", "fast", "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-fno-inline",
    "--output-split", "20000", "--output-split-cfuncs", "2000", "--output-groups", "24",
]

# Optimization of the generated C++. The model runs at -O1 and code that runs once at -O0. A file
# that --output-split could not cut holds one coroutine, the test sequence of a bench with every
# task inlined. It is compiled at -O0, because it is the longest compile and does little work.
OPT_FAST = "-O1"
OPT_SLOW = "-O0"
OPT_GLOBAL = "-O1"
OPT_LARGE = "-O0"
LARGE_FILE = 3000000

# Compiler jobs of one build when no job server is there. Under make the compiler takes its slots
# from make's job server.
BUILD_JOBS = 4

# Benches whose tests run long enough to pay for OPT_FAST. The other unit benches run for seconds,
# so their model is compiled at OPT_SLOW too.
OPTIMIZED_MODELS = ("tb_top", "tb_packer", "tb_sq_fetch")

root = os.environ["MR_ROOT"]
here = os.path.join(root, "dv", "coverage")


def expand(text):
    return text.replace("${MR_ROOT}", root).replace("$(MR_ROOT)", root)


def flatten(path, out):
    for raw in open(path):
        line = expand(raw.split("//")[0].strip())
        if not line:
            continue
        if line.startswith("-f "):
            flatten(line[3:].strip(), out)
        elif line not in out:
            out.append(line)
    return out


def read_list(path):
    tests = []
    for raw in open(path):
        fields = raw.split()
        if not fields or fields[0].startswith("#"):
            continue
        name, flist, top, seed, flags = fields[:5]
        if not name.startswith(("unit_", "top_")):
            continue
        extra = fields[5:]
        params = [a for a in extra if a.startswith("-G")]
        plusargs = [expand(a) for a in extra if not a.startswith("-G")]
        tests.append(dict(name=name, flist=expand(flist), top=top, seed=seed,
                          randinit="randinit=" in flags, xfail="xfail" in flags.split(","),
                          params=params,
                          plusargs=plusargs))
    return tests


def engines(test):
    for param in test["params"]:
        if param.startswith("-GNODES="):
            return int(param[8:])
    return 2 if test["top"] == "tb_top" else 1


def model_name(test):
    suffix = "".join("_" + re.sub(r"\W", "", p[2:]) for p in test["params"])
    return test["top"] + suffix


# Run one command into a log and return its exit status and the processor time of its process tree
def call(command, log):
    log.flush()
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


# Compile the generated C++ with the optimization levels above
def compile_model(obj, key, top, log):
    fast = OPT_FAST if key.startswith(OPTIMIZED_MODELS) else OPT_SLOW
    lines = ["OPT_FAST = " + fast, "OPT_SLOW = " + OPT_SLOW, "OPT_GLOBAL = " + OPT_GLOBAL]
    large = []
    for name in sorted(os.listdir(obj)):
        if name.endswith(".cpp") and os.path.getsize(os.path.join(obj, name)) > LARGE_FILE:
            large.append(name[:-4] + ".o")
            # Its own include replaces the precompiled header, which was built at OPT_FAST. The
            # settings are private, or the header built for this file would take them too.
            lines.append("%s.o: private OPT_FAST = %s" % (name[:-4], OPT_LARGE))
            lines.append("%s.o: private VK_PCH_I_FAST =" % name[:-4])
    with open(os.path.join(obj, "optimize.mk"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    # Start the longest compile first. Under make the compiler jobs take their slots from make's
    # job server, otherwise BUILD_JOBS of them run at once.
    command = ["make", "-C", obj, "-f", "V%s.mk" % top, "-f", "optimize.mk"]
    if "--jobserver-auth=" not in os.environ.get("MAKEFLAGS", ""):
        command += ["-j", str(BUILD_JOBS)]
    return call(command + large + ["default"], log)


# Build one test top with coverage
def build(key, test, build_dir):
    model_dir = os.path.join(build_dir, "models", key)
    os.makedirs(model_dir, exist_ok=True)
    files = flatten(test["flist"], [])
    skipped = [f for f in files if os.path.basename(f) in SKIPPED_CHECKERS]
    files = [f for f in files if f not in skipped]
    modules = [os.path.basename(f)[:-2] for f in files if f.endswith(".v")]
    for module in modules:
        cover = os.path.join(here, module + "_cov.sv")
        if os.path.exists(cover):
            files.append(cover)
    with open(os.path.join(model_dir, "files.f"), "w") as handle:
        handle.write("\n".join(files) + "\n")
    obj = os.path.join(model_dir, "obj")
    command = (["verilator"] + VERILATOR_FLAGS +
               ["-f", os.path.join(model_dir, "files.f"), "--top-module", test["top"],
                "--Mdir", obj, "-o", "sim"] + test["params"])
    start = time.time()
    with open(os.path.join(model_dir, "build.log"), "w") as log:
        rc, cpu = call(command, log)
        if rc == 0:
            rc, compile_cpu = compile_model(obj, key, test["top"], log)
            cpu += compile_cpu
    binary = os.path.join(obj, "sim")
    ok = rc == 0 and os.path.exists(binary)
    note = "".join(" (without %s)" % os.path.basename(f) for f in skipped)
    print("coverage: build %s %s in %.0f s, %.0f s of processor time%s" % (
        key, "done" if ok else "FAILED", time.time() - start, cpu, note), flush=True)
    return ok


# Run one test and keep its coverage data
def run(test, key, build_dir, timeout):
    binary = os.path.join(build_dir, "models", key, "obj", "sim")
    data = os.path.join(build_dir, "data", test["name"] + ".dat")
    log_path = os.path.join(build_dir, "logs", test["name"] + ".log")
    capture = os.path.join(build_dir, "capture", test["name"])
    os.makedirs(capture, exist_ok=True)
    if os.path.exists(data):
        os.remove(data)
    command = [binary, "+verilator+seed+" + test["seed"], "+verilator+coverage+file+" + data,
               "+CAPTURE_DIR=" + capture] + test["plusargs"]
    command.append("+verilator+rand+reset+" + ("2" if test["randinit"] else "0"))
    start = time.time()
    with open(log_path, "w") as log:
        try:
            rc = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                                 cwd=capture)
        except subprocess.TimeoutExpired:
            rc = "timeout"
    passed = rc == 0 and "TEST PASSED" in open(log_path, errors="replace").read()
    verdict = "pass" if passed else "FAIL"
    if test["xfail"]:
        verdict = "xpass" if passed else "xfail"
    print("coverage: test %s %s (exit %s) in %.0f s" % (test["name"], verdict, rc,
                                                       time.time() - start), flush=True)
    return passed and os.path.exists(data)


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or not fields[2].strip():
            print("coverage: %s line %d has no reason" % (path, number))
            sys.exit(EXIT_NOT_MEASURED)
        first, _, last = fields[1].partition("-")
        exclusions.append((fields[0], int(first), int(last or first), fields[2]))
    return exclusions


def read_info(path, sources):
    lines = {}
    branches = {}
    current = None
    for raw in open(path):
        raw = raw.strip()
        if raw.startswith("SF:"):
            name = os.path.basename(raw[3:])
            current = name if name in sources else None
            if current:
                lines.setdefault(current, {})
                branches.setdefault(current, {})
        elif current and raw.startswith("DA:"):
            number, count = raw[3:].split(",")[:2]
            lines[current][int(number)] = lines[current].get(int(number), 0) + int(count)
        elif current and raw.startswith("BRDA:"):
            number, block, arm, count = raw[5:].split(",")
            key = (int(number), block, arm)
            hits = 0 if count == "-" else int(count)
            branches[current][key] = branches[current].get(key, 0) + hits
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Read cover points from the merged data
def cover_points(path):
    points = {}
    for raw in open(path):
        if not raw.startswith("C ") or "v_user" not in raw:
            continue
        text, count = raw[2:].rsplit(" ", 1)
        fields = dict(re.findall(r"\x01(\w+)\x02([^\x01']*)", text))
        label = fields.get("o", "") or fields.get("page", "")
        if not label.startswith("c_"):
            continue
        points[label] = points.get(label, 0) + int(count)
    return points


# Tests of the list that the coverage run leaves out, each with its reason
def read_skipped(path):
    skipped = {}
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2 or not fields[1].strip():
            print("coverage: %s line %d has no reason" % (path, number))
            sys.exit(EXIT_NOT_MEASURED)
        skipped[fields[0]] = fields[1].strip()
    return skipped


def measured(list_path):
    skipped = read_skipped(os.path.join(here, "skipped_tests.txt"))
    return [t for t in read_list(list_path) if t["name"] not in skipped], skipped


# Print the builds and then the runs as NAME:MODEL, the engine benches and the most engines first,
# so that make starts the longest jobs first
def plan(list_path):
    tests, _ = measured(list_path)
    models = {}
    for test in tests:
        models.setdefault(model_name(test), test)
    count = {key: sum(1 for t in tests if model_name(t) == key) for key in models}
    order = sorted(models, key=lambda k: (not k.startswith("tb_top"), -engines(models[k]),
                                          -count[k]))
    runs = sorted(tests, key=lambda t: (not t["name"].startswith("top_"), -engines(t)))
    print(" ".join(order + ["%s:%s" % (t["name"], model_name(t)) for t in runs]))


def result_path(build_dir, item):
    return os.path.join(build_dir, "results", item)


def write_result(build_dir, item, verdict):
    with open(result_path(build_dir, item), "w") as handle:
        handle.write(verdict + "\n")


def read_result(build_dir, item):
    path = result_path(build_dir, item)
    return open(path).read().split()[0] if os.path.exists(path) else "missing"


def prepare(build_dir):
    for sub in ("models", "data", "logs", "capture", "results"):
        os.makedirs(os.path.join(build_dir, sub), exist_ok=True)
    for sub in ("data", "results"):
        for name in os.listdir(os.path.join(build_dir, sub)):
            os.remove(os.path.join(build_dir, sub, name))


def main():
    command, list_path = sys.argv[1], sys.argv[2]
    if command == "plan":
        plan(list_path)
        return 0
    build_dir = os.path.abspath(sys.argv[3])
    global BUILD_JOBS
    BUILD_JOBS = int(os.environ.get("COV_BUILD_JOBS", str(BUILD_JOBS)))
    timeout = int(os.environ.get("COV_TIMEOUT", "1200"))
    tests, skipped = measured(list_path)
    if command == "prepare":
        prepare(build_dir)
        print("coverage: %d tests on %d models, %d tests of the list left out (%s)" % (
            len(tests), len({model_name(t) for t in tests}), len(skipped),
            os.path.join("dv", "coverage", "skipped_tests.txt")), flush=True)
        return 0
    if command == "build":
        key = sys.argv[4]
        test = next(t for t in tests if model_name(t) == key)
        write_result(build_dir, "build-" + key, "pass" if build(key, test, build_dir) else "FAIL")
        return 0
    if command == "run":
        test = next(t for t in tests if t["name"] == sys.argv[4])
        key = model_name(test)
        if read_result(build_dir, "build-" + key) != "pass":
            print("coverage: test %s not run, model %s not built" % (test["name"], key))
            write_result(build_dir, test["name"], "FAIL")
            return 0
        passed = run(test, key, build_dir, timeout)
        verdict = "pass" if passed else "FAIL"
        if test["xfail"]:
            verdict = "xpass" if passed else "xfail"
        write_result(build_dir, test["name"], verdict)
        return 0
    return report(tests, skipped, build_dir)


def report(tests, skipped, build_dir):
    start = time.time()
    names = {t["name"] for t in read_list(sys.argv[2])}
    for name in sorted(set(skipped) - names):
        print("coverage: skipped test %s is not in the list" % name)
    keys = sorted({model_name(t) for t in tests})
    failed = [k for k in keys if read_result(build_dir, "build-" + k) != "pass"]
    failed += [t["name"] for t in tests if read_result(build_dir, t["name"]) in ("FAIL", "missing")]
    data = [os.path.join(build_dir, "data", t["name"] + ".dat") for t in tests
            if read_result(build_dir, t["name"]) in ("pass", "xpass")]
    data = [d for d in data if os.path.exists(d)]
    if not data:
        print("coverage: no coverage data")
        return EXIT_NOT_MEASURED

    # Merge the data of the passing tests
    merged = os.path.join(build_dir, "merged.dat")
    info = os.path.join(build_dir, "merged.info")
    if subprocess.call(["verilator_coverage", "--write", merged, "--write-info", info] + data,
                       stdout=subprocess.DEVNULL):
        print("coverage: merge failed")
        return EXIT_NOT_MEASURED
    subprocess.call(["verilator_coverage", "--annotate", os.path.join(build_dir, "annotated"),
                     merged], stdout=subprocess.DEVNULL)

    # Restrict to the RTL of the small build and apply exclusions
    source_paths = [f for f in flatten(os.path.join(root, "rtl", "mr_small.f"), [])
                    if f.endswith(".v")]
    sources = {os.path.basename(f) for f in source_paths}

    # A file without procedural blocks holds only instances and continuous assignments, which
    # carry no line or branch points, so it has no data even when it is reached
    structural = set()
    for path in source_paths:
        text = re.sub(r"//.*", "", open(path).read())
        if not re.search(r"\balways\b", text):
            structural.add(os.path.basename(path))
    lines, branches = read_info(info, sources)
    exclusions = read_exclusions(os.path.join(here, "exclusions.txt"))
    used = set()
    for name, first, last, _ in exclusions:
        for number in range(first, last + 1):
            if number in lines.get(name, {}):
                del lines[name][number]
                used.add((name, first))
            for key in [k for k in branches.get(name, {}) if k[0] == number]:
                del branches[name][key]
                used.add((name, first))
    for name, first, last, _ in exclusions:
        if (name, first) not in used:
            print("coverage: exclusion %s %d-%d matches no coverage point" % (name, first, last))

    # Report per file and overall
    report = []
    uncovered = []
    totals = [0, 0, 0, 0]
    missing = sorted(sources - set(lines) - structural)
    for name in sorted(lines):
        line_hit = sum(1 for c in lines[name].values() if c)
        branch_hit = sum(1 for c in branches[name].values() if c)
        counts = [line_hit, len(lines[name]), branch_hit, len(branches[name])]
        totals = [a + b for a, b in zip(totals, counts)]
        report.append("%-22s %6d/%-6d %6.1f%% %6d/%-6d %6.1f%%" % (
            name, counts[0], counts[1], percent(counts[0], counts[1]), counts[2], counts[3],
            percent(counts[2], counts[3])))
        for number in sorted(n for n, c in lines[name].items() if not c):
            uncovered.append("%s:%d line" % (name, number))
        for key in sorted(k for k, c in branches[name].items() if not c):
            uncovered.append("%s:%d branch %s" % (name, key[0], key[2]))
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    report.append("%-22s %6d/%-6d %6.1f%% %6d/%-6d %6.1f%%" % (
        "total", totals[0], totals[1], line_pct, totals[2], totals[3], branch_pct))
    header = "%-22s %13s %7s %13s %7s" % ("file", "lines", "", "branches", "")
    with open(os.path.join(build_dir, "report.txt"), "w") as handle:
        handle.write("\n".join([header] + report) + "\n")
    with open(os.path.join(build_dir, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")
    print(header)
    print("\n".join(report))
    print("coverage: %d exclusions, uncovered points in %s" % (
        len(exclusions), os.path.join(build_dir, "uncovered.txt")))
    for name in sorted(structural - set(lines)):
        print("coverage: %s has no coverage points (instances and continuous assignments only)"
              % name)

    # Cover points of the test plan
    points = cover_points(merged)
    expected = sorted(set(re.findall(r"^\s*(c_\w+)\s*:", "".join(
        open(os.path.join(here, f)).read() for f in os.listdir(here) if f.endswith("_cov.sv")),
        re.M)))
    for label in expected:
        count = points.get(label, 0)
        print("cover: %-26s %s (%d)" % (label, "hit" if count else "MISSED", count))
    missed = [label for label in expected if not points.get(label)]

    print("coverage: %d of %d tests measured, report in %.0f s" % (len(data), len(tests),
                                                                  time.time() - start))
    status = 0
    if missing:
        print("coverage: no data for %s" % " ".join(missing))
        status = EXIT_NOT_MEASURED
    if failed:
        print("coverage: not measured: %s" % " ".join(failed))
        status = EXIT_NOT_MEASURED
    short = []
    if line_pct < TARGET_LINES:
        short.append("lines %.1f%% of %.0f%%" % (line_pct, TARGET_LINES))
    if branch_pct < TARGET_BRANCHES:
        short.append("branches %.1f%% of %.0f%%" % (branch_pct, TARGET_BRANCHES))
    if missed:
        short.append("%d cover points missed" % len(missed))
    if short:
        print("coverage: below target: %s" % ", ".join(short))
        status = status or EXIT_SHORTFALL
    else:
        print("coverage: target met")
    return status


if __name__ == "__main__":
    sys.exit(main())
