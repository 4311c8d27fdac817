#!/usr/bin/env python3
"""Deliberate test bugs: draw RTL lines, apply one fault each to a copy, run."""

import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
PROOFS = os.path.join(ROOT, "dv", "mutants", "equiv", "proofs.txt")
WORK = os.environ.get("MUTANT_BUILD", os.path.join(ROOT, "build", "mutants"))
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "result", "context"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", ">"),
    (">=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1'b1", " - 1'b1"),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|valid|ready|state|count|full|empty|last|done|busy|"
    r"epoch|credit|ptr|head|tail|pending|grant|_reg\s*<=\s*1'b)", re.I)


def rtl_lines(units):
    """Candidate lines: assignments and conditions inside unit bodies."""
    out = []
    for unit, files in units.items():
        for rel in files:
            path = os.path.join(ROOT, rel)
            with open(path) as handle:
                text = handle.readlines()
            in_ports = True
            for number, line in enumerate(text, 1):
                stripped = line.strip()
                if stripped.startswith(");"):
                    in_ports = False
                    continue
                if in_ports or not stripped or stripped.startswith("//"):
                    continue
                if stripped.startswith(("localparam", "wire ", "reg ", "input",
                                        "output", "integer", "genvar", "`", "for ")):
                    continue
                if mutate(line)[0] is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(line) else "data"
                out.append((unit, kind, rel, number, line.rstrip("\n")))
    return out


def comparison_at(line, index):
    """A '<=' inside parentheses is a comparison, elsewhere an assignment."""
    depth = 0
    for char in line[:index]:
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
    return depth > 0


def mutate(line):
    code = line.split("//")[0]
    for old, new in OPERATORS:
        start = 0
        while True:
            index = code.find(old, start)
            if index < 0:
                break
            start = index + 1
            if old in ("<=", " < ", " > ", ">=") and not comparison_at(code, index):
                continue
            if old in (" < ", " > ") and code[index:index + len(old) + 1].endswith("="):
                continue
            if old == "!" and code[index:index + 2] == "!=":
                continue
            return line[:index] + new + line[index + len(old):], old, new
    return None, None, None


def draw(spec_path, count, seed, only_kind=None):
    """Draw lines with shuf, half control and half data, and write the table."""
    units = {}
    tests = {}
    with open(spec_path) as handle:
        for row in handle:
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            unit, test, *files = row.split()
            units[unit] = files
            tests[unit] = test
    candidates = rtl_lines(units)
    listing = os.path.join(WORK, "candidates.txt")
    os.makedirs(os.path.dirname(listing), exist_ok=True)
    with open(listing, "w") as handle:
        for index, cand in enumerate(candidates):
            handle.write("%d\n" % index)
    source = os.path.join(WORK, "seed.bin")
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    order = subprocess.run(["shuf", "--random-source=" + source, listing],
                           check=True, capture_output=True, text=True).stdout.split()
    rows = []
    existing = read_table()
    next_id = max([int(r["id"][1:]) for r in existing] + [0]) + 1
    taken = {(r["file"], r["line"]) for r in existing}
    want = {"control": count // 2, "data": count - count // 2}
    if only_kind:
        want = {"control": 0, "data": 0}
        want[only_kind] = count
    per_unit = {}
    limit = max(2, (count + len(units) - 1) // len(units) + 1)
    for index in order:
        unit, kind, rel, number, line = candidates[int(index)]
        if want[kind] == 0 or (rel, str(number)) in taken:
            continue
        if per_unit.get(unit, 0) >= limit:
            continue
        new, old_op, new_op = mutate(line)
        if new is None:
            continue
        with open(os.path.join(ROOT, rel)) as handle:
            above = handle.readlines()[number - 2].strip() if number > 1 else ""
        rows.append({"id": "M%02d" % next_id, "unit": unit, "kind": kind,
                     "file": rel, "line": str(number), "old": line.strip(),
                     "new": new.strip(), "test": tests[unit], "result": "",
                     "context": above})
        next_id += 1
        want[kind] -= 1
        per_unit[unit] = per_unit.get(unit, 0) + 1
        taken.add((rel, str(number)))
        if not any(want.values()):
            break
    write_table(existing + rows)
    print("mutants: drew %d rows" % len(rows))


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        row.setdefault("context", "")
        if row["context"] is None:
            row["context"] = ""
    return rows


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def apply(row, target):
    """Write the row's fault into the copy at target; False if its line is gone."""
    with open(target) as handle:
        text = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(text) or text[number].strip() != row["old"]:
        # Follow the line when edits above it moved it, telling equal lines
        # apart by the line above them
        matches = [i for i, line in enumerate(text) if line.strip() == row["old"]]
        if len(matches) > 1 and row.get("context"):
            matches = [i for i in matches if i > 0 and text[i - 1].strip() == row["context"]]
        if len(matches) != 1:
            return False
        number = matches[0]
        row["line"] = str(number + 1)
    text[number] = text[number].replace(row["old"], row["new"])
    with open(target, "w") as handle:
        handle.writelines(text)
    return True


def read_proofs():
    """Rows shown equivalent, each with the equivalence config of its file."""
    proofs = {}
    with open(PROOFS) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                key, config = line.split()
                proofs[key] = config
    return proofs


def prove(row, config, jobs=2):
    """Prove the mutated file equal to the design; anything but a pass fails. With jobs None
    the partitions take their slots from make's job server."""
    work = os.path.join(WORK, "equiv", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gate = os.path.join(work, os.path.basename(row["file"]))
    shutil.copy(os.path.join(ROOT, row["file"]), gate)
    if not apply(row, gate):
        print("mutants: %s proof: line is gone" % row["id"])
        return False
    with open(os.path.join(ROOT, "dv", "mutants", "equiv", config)) as handle:
        text = handle.read().replace("@ROOT@", ROOT).replace("@GATE@", gate)
    job = os.path.join(work, row["id"] + ".eqy")
    with open(job, "w") as handle:
        handle.write(text)
    print("mutants: %s proving equivalence with %s" % (row["id"], config))
    log = os.path.join(work, "eqy.log")
    try:
        with open(log, "w") as handle:
            option = ["-j", str(jobs)] if jobs else []
            code = subprocess.run(["eqy", "-f"] + option + [job], cwd=work, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=900).returncode
    except (OSError, subprocess.TimeoutExpired) as error:
        print("mutants: %s proof did not finish: %s" % (row["id"], error))
        return False
    with open(log) as handle:
        output = handle.read()
    passed = code == 0 and "DONE (PASS" in output
    print("mutants: %s proof %s, see %s" % (row["id"], "passed" if passed else "failed", log))
    return passed


def run_one(row, sim_run, sim_elab, tests):
    """Apply one row to its own copy of the tree and run its test there."""
    work = os.path.join(WORK, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder),
                        ignore=shutil.ignore_patterns("mutants"))
    if not apply(row, os.path.join(work, row["file"])):
        return "line is gone"
    name, flist, top, seed = tests[row["test"]][:4]
    plus = tests[row["test"]][5:]
    flist = flist.replace("${MR_ROOT}", work)
    env = dict(os.environ, MR_ROOT=work)
    log = os.path.join(work, "run.log")
    elab = "%s -f %s --top %s" % (sim_elab, flist, top)
    with open(log, "w") as handle:
        built = subprocess.run(elab, shell=True, cwd=work, env=env, stdout=handle,
                               stderr=subprocess.STDOUT, timeout=900).returncode == 0
    if not built:
        return "does not build"
    command = "%s -f %s --top %s --seed %s %s" % (sim_run, flist, top, seed, " ".join(plus))
    try:
        with open(log, "w") as handle:
            code = subprocess.run(command, shell=True, cwd=work, env=env, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=900).returncode
    except subprocess.TimeoutExpired:
        return "time-out"
    with open(log) as handle:
        output = handle.read()
    if "TEST PASSED" in output and code == 0:
        return "survived"
    return "killed"


def read_tests(tests_list):
    tests = {}
    with open(tests_list) as handle:
        for row in handle:
            parts = row.split()
            if parts and not parts[0].startswith("#"):
                tests[parts[0]] = parts
    return tests


def chosen_rows(selected_units):
    return [r for r in read_table() if not selected_units or r["unit"] in selected_units]


def result_path(key):
    return os.path.join(WORK, "results", key)


def order(selected_units):
    """Print the row ids to run, those with an equivalence proof first."""
    proofs = read_proofs()
    rows = sorted(chosen_rows(selected_units), key=lambda r: r["id"] not in proofs)
    print(" ".join(r["id"] for r in rows))


def prepare():
    folder = os.path.dirname(result_path("M00"))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)


def one(key, sim_run, sim_elab, tests_list):
    """Run one row and record its verdict. A row with an equivalence proof is proved as soon as
    it survives, and the proof's partitions take their slots from make's job server."""
    rows = {r["id"]: r for r in read_table()}
    row = rows[key]
    proofs = read_proofs()
    try:
        verdict = run_one(row, sim_run, sim_elab, read_tests(tests_list))
    except Exception as error:
        verdict = "error: %s" % error
    proved = ""
    if verdict == "survived" and key in proofs:
        under_make = "--jobserver-auth=" in os.environ.get("MAKEFLAGS", "")
        proved = "proved" if prove(row, proofs[key], None if under_make else 2) else "unproved"
    os.makedirs(os.path.dirname(result_path(key)), exist_ok=True)
    with open(result_path(key), "w") as handle:
        handle.write("%s\t%s\t%s\n" % (verdict, proved, row["line"]))
    print("mutants: %s %s %s:%s by %s: %s" % (key, row["unit"], row["file"], row["line"],
                                             row["test"], verdict))


def report(selected_units):
    """Record the verdict of every row in the table and print the totals."""
    rows = read_table()
    chosen = [r for r in rows if not selected_units or r["unit"] in selected_units]
    proved = {}
    verdicts = []
    for row in chosen:
        path = result_path(row["id"])
        if not os.path.exists(path):
            verdict, proof = "not run", ""
        else:
            with open(path) as handle:
                verdict, proof, line = handle.read().rstrip("\n").split("\t")
            row["line"] = line
        proved[row["id"]] = proof == "proved"
        row["result"] = verdict
        verdicts.append(verdict)
    waivers = {}
    waiver_file = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
    if os.path.exists(waiver_file):
        with open(waiver_file) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, reason = line.split(None, 1)
                    waivers[key] = reason.strip()
    if len(waivers) > 2:
        print("mutants: %d waivers, at most 2 are allowed" % len(waivers))
        return False
    proofs = read_proofs()
    for index, row in enumerate(chosen):
        if verdicts[index] == "survived" and row["id"] in proofs:
            if proved.get(row["id"]):
                verdicts[index] = "equivalent"
                row["result"] = "survived, proved equivalent"
            else:
                row["result"] = "survived, proof failed"
        if verdicts[index] == "survived" and row["id"] in waivers:
            verdicts[index] = "waived"
            row["result"] = "survived, waived"
            print("mutants: %s waived: %s" % (row["id"], waivers[row["id"]]))
        if verdicts[index] not in ("killed", "equivalent", "waived"):
            print("mutants: %s %s" % (row["id"], row["result"]))
    write_table(rows)
    count = {v: verdicts.count(v) for v in set(verdicts)}
    known = ("killed", "equivalent", "waived", "survived")
    print("mutants: %d killed, %d proved equivalent, %d waived, %d survived, %d other" % (
        count.get("killed", 0), count.get("equivalent", 0), count.get("waived", 0),
        count.get("survived", 0), len(verdicts) - sum(count.get(v, 0) for v in known)))
    return all(v in ("killed", "equivalent", "waived") for v in verdicts) and len(verdicts) > 0


def equiv(ids):
    """Run the equivalence proofs of the listed rows alone."""
    proofs = read_proofs()
    rows = {r["id"]: r for r in read_table()}
    chosen = ids or sorted(proofs)
    passed = True
    for key in chosen:
        if key not in proofs or key not in rows:
            print("mutants: %s has no equivalence proof" % key)
            passed = False
        elif not prove(rows[key], proofs[key]):
            passed = False
    return passed and len(chosen) > 0


def units(index):
    return sys.argv[index].split(",") if len(sys.argv) > index and sys.argv[index] else []


if __name__ == "__main__":
    if sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), int(sys.argv[4]),
             sys.argv[5] if len(sys.argv) > 5 else None)
    elif sys.argv[1] == "order":
        order(units(2))
    elif sys.argv[1] == "prepare":
        prepare()
    elif sys.argv[1] == "one":
        one(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5])
    elif sys.argv[1] == "report":
        sys.exit(0 if report(units(2)) else 1)
    elif sys.argv[1] == "equiv":
        ids = sys.argv[2].split(",") if len(sys.argv) > 2 and sys.argv[2] else []
        sys.exit(0 if equiv(ids) else 1)
