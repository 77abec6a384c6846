#!/usr/bin/env python3
"""Planted-fault runs. The rows of mutants.tsv are deliberate test bugs: each
is applied to a copy of the repository, never to the product, and the named
test must fail on that copy."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
NOTE = "# deliberate test bugs: each row is applied to a copy of the RTL by mutants.py, never to the product\n"

UNITS = ["jobs", "axi", "e2e", "cond", "cov", "qr", "cb", "match", "peak", "safety", "alive", "mvdr"]

# shared cells that belong to one unit's draw
FILE_UNITS = {"rtl/common/hd_secded_enc.sv": "cb", "rtl/common/hd_secded_dec.sv": "cb",
              "rtl/common/hd_cordic_stage.sv": "qr", "rtl/common/hd_divider.sv": "peak",
              "rtl/common/hd_add_split.sv": "match"}

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    ("~", ""),
]

CONTROL = re.compile(r"valid|ready|state|count|ptr|credit|busy|enable|idle|first|last|pending|full|empty|\bif\b")


def candidate_lines(path):
    skip = 0
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                skip += 1
            if skip:
                if stripped.startswith("`endif"):
                    skip -= 1
                continue
            if stripped.startswith("//") or not stripped:
                continue
            if re.match(r"(localparam|parameter|typedef|logic|input|output|import)\b", stripped):
                continue
            for old, new in OPERATORS:
                if old in text.split("//")[0]:
                    yield number, text.rstrip("\n"), old, new
                    break


def changed_lines(since, path):
    """Line numbers of path added or changed since a commit, from git's zero-context diff."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", path],
                          capture_output=True, text=True, check=True).stdout
    if not diff and subprocess.run(["git", "-C", ROOT, "cat-file", "-e", f"{since}:{path}"],
                                   capture_output=True).returncode != 0:
        sys.exit(f"{path} is not in {since} and not tracked: name it with --whole")
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        sys.exit("mutants.tsv exists: rows are only added (--add)")
    rows = read_table() if os.path.exists(TABLE) else []

    # a row's line may have moved since its draw, so its present line is taken as well
    taken = {(row["file"], row["line"]) for row in rows}
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        if os.path.exists(path):
            with open(path) as handle:
                index = find_line(row, handle.read().split("\n"))
            if index is not None:
                taken.add((row["file"], str(index + 1)))
    pools = {"control": [], "other": []}
    if args.files:
        sources = [(FILE_UNITS.get(path, path.split("/")[1]), path) for path in args.files]
    else:
        sources = [(unit, os.path.join("rtl", unit, name)) for unit in UNITS
                   for name in sorted(os.listdir(os.path.join(ROOT, "rtl", unit)))]
    for unit, path in sources:
        changed = changed_lines(args.since, path) if args.since and path not in args.whole else None
        for number, text, old, new in candidate_lines(os.path.join(ROOT, path)):
            if (path, str(number)) in taken or (changed is not None and number not in changed):
                continue
            kind = "control" if CONTROL.search(text) else "other"
            pools[kind].append("\t".join([unit, kind, path, str(number), old, new]))
    drawn = []
    for kind in args.kinds:
        seed = f"{args.seed}-{kind}"
        result = subprocess.run(
            ["bash", "-c", f"shuf -n {args.count // len(args.kinds)} --random-source=<(yes '{seed}')"],
            input="\n".join(pools[kind]) + "\n", capture_output=True, text=True, check=True)
        drawn += [line.split("\t") for line in result.stdout.splitlines() if line]
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for unit, kind, path, number, old, new in drawn:
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path, "line": number,
                     "old": text.strip(), "new": text.strip().replace(old, new, 1),
                     "test": default_test(unit)})
        next_id += 1
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def default_test(unit):
    own = {"axi": "unit-axi", "e2e": "unit-e2e", "qr": "unit-qr", "peak": "unit-peak", "match": "unit-match",
           "safety": "unit-safety", "alive": "unit-safety", "cond": "unit-front", "cov": "unit-front",
           "cb": "unit-front", "jobs": "unit-jobs", "mvdr": "unit-mvdr"}
    return own[unit]


def test_command(test, build):
    if test.startswith("unit-"):
        return ["bash", f"dv/unit/{test[5:]}/run.sh", build]
    return ["bash", "dv/run.sh", test, build]


def find_line(row, lines):
    """Index of the row's line: the drawn line number, or, after edits moved it, the line nearest
    to it that still holds the old text. None when the text is gone."""
    index = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return min(matches, key=lambda number: abs(number - index)) if matches else None


def apply_row(row, tree):
    """Writes the row's new text over its line in the copy at tree, false when the line is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = find_line(row, lines)
    if index is None:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def read_table():
    with open(TABLE) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def read_waivers():
    waived = {}
    waiver_file = os.path.join(ROOT, "dv", "mutants", "waived.tsv")
    if os.path.exists(waiver_file):
        with open(waiver_file) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, reason = line.rstrip("\n").split("\t", 1)
                    waived[key] = reason
    return waived


def verdict_file(row):
    return os.path.join(ROOT, "build", "mutants", row["id"] + ".verdict")


def run_one(row, build, waived):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    if os.path.exists(verdict_file(row)):
        os.remove(verdict_file(row))
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    verdict = "line gone" if not apply_row(row, work) else test_row(row, build, work)

    # a survivor passes only when its equivalence proof runs and succeeds now
    script = os.path.join(ROOT, "dv", "mutants", "equiv", row["id"], "run.sh")
    if verdict == "survived" and row["id"] not in waived and os.path.exists(script):
        try:
            proof = subprocess.run(["bash", script], cwd=ROOT, capture_output=True, text=True,
                                   env=dict(os.environ, BUILDS=build), timeout=3600)
            if proof.returncode == 0:
                verdict = "proved equivalent"
        except subprocess.TimeoutExpired:
            pass
    with open(verdict_file(row), "w") as handle:
        handle.write(verdict + "\n")

    # the copy and its simulator build take about half a gigabyte, so only the test log is kept
    log = os.path.join(work, "mutant.log")
    if os.path.exists(log):
        shutil.move(log, os.path.join(ROOT, "build", "mutants", row["id"] + ".log"))
    shutil.rmtree(work, ignore_errors=True)
    return verdict


def test_row(row, build, work):
    log = os.path.join(work, "mutant.log")
    with open(log, "w") as handle:
        try:
            result = subprocess.run(test_command(row["test"], build), cwd=work, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=1800)
        except subprocess.TimeoutExpired:
            return "time-out"
    with open(log) as handle:
        text = handle.read()
    # a build error or a time-out is never a kill
    if "%Error: Exiting due to" in text or re.search(r"\.cpp:\d+:\d+: error:", text):
        return "build error"
    if result.returncode == 0:
        return "survived"
    return "killed"


def line(row, verdict, waived):
    """The row's report line and whether the row passes."""
    ok = verdict in ("killed", "proved equivalent") or (verdict == "survived" and row["id"] in waived)
    note = f" (waived: {waived[row['id']]})" if verdict == "survived" and row["id"] in waived else ""
    return f"{'PASS' if ok else 'FAIL'} mutant-{row['id']} {row['file']}:{row['line']} {verdict}{note}", ok


def run(args):
    rows = [row for row in read_table() if not args.only or row["id"] in args.only]
    unknown = set(args.only) - {row["id"] for row in rows}
    if unknown:
        sys.exit(f"no such rows: {' '.join(sorted(unknown))}")
    waived = read_waivers()
    failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = pool.map(lambda row: run_one(row, args.build, waived), rows)
        for row, verdict in zip(rows, verdicts):
            text, ok = line(row, verdict, waived)
            print(text, flush=True)
            failed += not ok
    return 1 if failed else 0


def report():
    waived = read_waivers()
    passed = failed = 0
    for row in read_table():
        try:
            with open(verdict_file(row)) as handle:
                verdict = handle.read().strip()
        except FileNotFoundError:
            verdict = "did not run"
        text, ok = line(row, verdict, waived)
        print(text)
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", default="herder-doa")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", action="store_true")
    draw_parser.add_argument("--kinds", nargs="+", default=["control", "other"])
    draw_parser.add_argument("--since", help="draw only from lines added or changed since this commit")
    draw_parser.add_argument("--whole", nargs="+", default=[],
                             help="files drawn from in full with --since")
    draw_parser.add_argument("--files", nargs="+", help="draw from these files only")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="small")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("only", nargs="*")
    sub.add_parser("list")
    sub.add_parser("report")
    apply_parser = sub.add_parser("apply")
    apply_parser.add_argument("id")
    apply_parser.add_argument("tree")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "apply":
        row = next(row for row in read_table() if row["id"] == args.id)
        if not apply_row(row, args.tree):
            sys.exit(f"{args.id}: line {row['line']} of {row['file']} has changed")
        return 0
    if args.command == "list":
        print("\n".join(row["id"] for row in read_table()))
        return 0
    if args.command == "report":
        return report()
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
