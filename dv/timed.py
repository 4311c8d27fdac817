#!/usr/bin/env python3
# Wall and processor time of the parts of make check
import os
import subprocess
import sys
import time


# Run a command and add its start, end and processor time to the part's file
def record(folder, part, command):
    os.makedirs(folder, exist_ok=True)
    start = time.time()
    process = subprocess.Popen(command)
    while True:
        try:
            _, status, usage = os.wait4(process.pid, 0)
            break
        except InterruptedError:
            continue
    code = os.waitstatus_to_exitcode(status)
    line = "%.3f %.3f %.3f %d\n" % (start, time.time(), usage.ru_utime + usage.ru_stime, code)
    with open(os.path.join(folder, part + ".times"), "a") as handle:
        handle.write(line)
    return code


def minutes(seconds):
    return "%7.1f" % (seconds / 60.0)


# Print each part's span from its first start to its last end, and its processor time
def report(folder, total):
    rows = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".times"):
            continue
        spans = [[float(f) for f in line.split()[:3]] for line in open(os.path.join(folder, name))]
        if not spans:
            continue
        wall = max(s[1] for s in spans) - min(s[0] for s in spans)
        rows.append((name[:-6], wall, sum(s[2] for s in spans), len(spans)))
    print("%-10s %6s %12s %13s" % ("part", "jobs", "wall (min)", "processor (min)"))
    for part, wall, cpu, count in rows:
        if part != total:
            print("%-10s %6d %12s %13s" % (part, count, minutes(wall), minutes(cpu)))
    for part, wall, cpu, count in rows:
        if part == total:
            print("%-10s %6s %12s %13s" % ("total", "", minutes(wall), minutes(cpu)))


if __name__ == "__main__":
    if sys.argv[1] == "record":
        sys.exit(record(sys.argv[2], sys.argv[3], sys.argv[4:]))
    report(sys.argv[2], sys.argv[3])
