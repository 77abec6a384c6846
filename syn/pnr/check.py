#!/usr/bin/env python3
"""Pass or fail one routed layout from the flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
DRC_PREFIXES = ("violation type:", "srcs:", "bbox", "comment:", "congestion information:")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def read_slacks(path):
    slacks = {}
    unrouted = None
    section = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or set(line.strip()) == {"-"} or words == ["Group", "Slack"]:
            continue
        if len(words) == 2 and words[0] in CHECKS and words[1] in CORNERS:
            section = (words[0], words[1])
            slacks.setdefault(section, [])
        elif len(words) == 2 and words[0] == "unrouted" and words[1].isdigit():
            unrouted = int(words[1])
        elif section and len(words) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", words[1]):
            slacks[section].append(float(words[1]))
        else:
            fail(f"{path.name}: cannot parse '{line}'")
    for check in CHECKS:
        for corner in CORNERS:
            if not slacks.get((check, corner)):
                fail(f"{path.name}: no {check} slack at {corner}")
    if unrouted is None:
        fail(f"{path.name}: no count of unrouted nets")
    return {key: min(values) for key, values in slacks.items()}, unrouted


def count_drc(path):
    count = 0
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text:
            continue
        if not text.startswith(DRC_PREFIXES):
            fail(f"{path.name}: cannot parse '{line}'")
        if text.startswith("violation type:"):
            count += 1
    return count


def read_proofs(path, top):
    proofs = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 4 or not words[2].isdigit() or not words[3].isdigit():
            fail(f"{path.name}: cannot parse '{line}'")
        name, verdict, cells, seconds = words
        proofs[name] = (verdict, int(cells), int(seconds))
    if top not in proofs:
        fail(f"{path.name}: no proof of {top}")
    return proofs


def run_time(log_dir):
    total = 0.0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        fail(f"no logs in {log_dir}")
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            found = re.match(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)", line)
            if found:
                hours, minutes, seconds = found.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check.py WORK_DIR TOP")
    work, top = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports/asap7" / top / "base"
    logs = work / "logs/asap7" / top / "base"
    verdicts = work / "equiv/verdicts.txt"
    for needed in (reports / "6_signoff.rpt", reports / "5_route_drc.rpt", logs / "6_report.json",
                   verdicts):
        if not needed.is_file():
            fail(f"missing {needed}")

    slacks, unrouted = read_slacks(reports / "6_signoff.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    metrics = json.loads((logs / "6_report.json").read_text())
    try:
        cells = (metrics["finish__design__instance__count"]
                 - metrics["finish__design__instance__count__class:fill_cell"]
                 - metrics["finish__design__instance__count__class:tap_cell"])
        area = metrics["finish__design__instance__area"]
    except KeyError as missing:
        fail(f"6_report.json: no {missing}")
    minutes = run_time(logs) / 60
    proofs = read_proofs(verdicts, top)
    proof_minutes = sum(seconds for _, _, seconds in proofs.values()) / 60

    figures = " ".join(f"{check}_{corner}={slacks[(check, corner)]:+.1f}"
                       for corner in CORNERS for check in CHECKS)
    summary = (f"{top} {figures} cells={cells} area={area:.1f} drc={drc} "
               f"unrouted={unrouted} minutes={minutes:.1f} proofs={len(proofs)} "
               f"proof_minutes={proof_minutes:.1f}")
    (work / "signoff.txt").write_text(summary + "\n")
    print(summary)

    faults = [f"{check} slack {value:+.1f} ps at {corner}"
              for (check, corner), value in slacks.items() if value < 0]
    if drc:
        faults.append(f"{drc} router DRC violations")
    if unrouted:
        faults.append(f"{unrouted} unrouted nets")
    faults += [f"{name} {verdict}" for name, (verdict, _, _) in proofs.items() if verdict != "proved"]
    if faults:
        fail(f"{top}: " + ", ".join(faults))
    print(f"PASS {top}")


if __name__ == "__main__":
    main()
