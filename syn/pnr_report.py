#!/usr/bin/env python3
"""Summary of the layout runs, one line per unit."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", re.M)


def read_summary(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("cells", "area", "unrouted"):
            figures[words[0]] = float(words[1])
        elif len(words) == 6 and words[0] in CORNERS and words[2] == "worst":
            figures[(words[0], words[1], "worst")] = float(words[3])
            figures[(words[0], words[1], "total")] = float(words[5])
    return figures


def count_drc(route_log):
    # The router's count after its last iteration
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text(errors="replace"))
    return int(counts[-1]) if counts else None


def flow_seconds(log_dir):
    total = 0.0
    for log in log_dir.glob("*.log"):
        for hours, minutes, seconds in ELAPSED.findall(log.read_text(errors="replace")):
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def unit_line(build, unit):
    base = build / unit / "flow"
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"
    missing = []

    summary = reports / "6_summary.rpt"
    figures = read_summary(summary) if summary.exists() else {}
    needed = ["cells", "area", "unrouted"] + [
        (corner, check, kind) for corner in CORNERS for check in ("setup", "hold") for kind in ("worst", "total")
    ]
    missing += [f"6_summary.rpt:{key if isinstance(key, str) else ' '.join(key)}" for key in needed if key not in figures]

    route_log = logs / "5_2_route.log"
    drc = count_drc(route_log) if route_log.exists() else None
    if drc is None:
        missing.append("5_2_route.log:violations")

    proof_file = build / unit / "equivalence.txt"
    proof_words = proof_file.read_text().split() if proof_file.exists() else []
    proof = proof_words[0] if proof_words else None
    if proof is None:
        missing.append("equivalence.txt")
    proof_seconds = next((int(word.split("=")[1]) for word in proof_words if word.startswith("seconds=")), 0)

    if missing:
        return f"{unit:<11} missing: {', '.join(missing)}", False

    slacks = " ".join(
        f"{figures[(corner, check, 'worst')]:>8.1f}/{figures[(corner, check, 'total')]:<9.1f}"
        for corner in CORNERS
        for check in ("setup", "hold")
    )
    met = (
        drc == 0
        and figures["unrouted"] == 0
        and proof == "PASS"
        and all(figures[(corner, check, "worst")] >= 0 for corner in CORNERS for check in ("setup", "hold"))
    )
    line = (
        f"{unit:<11} {int(figures['cells']):>8} {figures['area']:>9.0f} {slacks} "
        f"{drc:>4} {int(figures['unrouted']):>4} {proof:<5} {flow_seconds(logs) / 60:>5.1f} {proof_seconds / 60:>5.1f}"
    )
    return line, met


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py BUILD_DIR UNIT...")
    build = Path(sys.argv[1])
    print("Worst/total slack in ps: WC setup, WC hold, BC setup, BC hold. Times in minutes.")
    print(f"{'unit':<11} {'cells':>8} {'area_um2':>9} {'slack (WNS/TNS) per corner':<75} {'drc':>4} "
          f"{'open':>4} {'equiv':<5} {'flow':>5} {'equiv':>5}")
    failed = []
    for unit in sys.argv[2:]:
        line, met = unit_line(build, unit)
        print(line)
        if not met:
            failed.append(unit)
    if failed:
        print(f"not met or not complete: {' '.join(failed)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
