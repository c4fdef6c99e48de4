#!/usr/bin/env python3
"""Merge the coverage runs and report RTL line, branch and cover point coverage."""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

KINDS = ("line", "branch", "all")
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh", ".f", ".vlt", ".c", ".h")

# Counters that the top-level environment prints on its "cover:" lines, for
# each cover point of the test plan. A point is hit when every counter named
# for it sums to more than zero over the passing runs.
PLAN_COUNTERS = {
    "Host read data interleaved across IDs": ["read ID switches"],
    "PRP list chained across pages, first list at a nonzero offset": [
        "chained PRP lists",
        "list offsets",
    ],
    "Host data window split across two pages": ["split windows"],
    "DRAM responses out of order": ["DRAM reads reordered"],
    "Media error with 1, 2 and 3 failed attempts": [
        "failed attempts 1",
        "failed attempts 2",
        "failed attempts 3",
    ],
    "CQ wrap with phase toggle": ["CQ wraps"],
    "Read overlapping a write to the same chunk": ["reads overlapping a write"],
    "Shared block references, zero chunks and blocks freed between checks": [
        "shared references",
        "zero chunks",
        "net blocks freed",
    ],
}


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--test-plan", default="")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("results", nargs="+", help="result files of the Verilator test runs")
    return parser.parse_args()


# Runs and their data


def collect_runs(results):
    """Reads the result line that make test wrote for each Verilator run.

    The line holds PASS, FAIL, KNOWN (a listed known failure that failed) or
    FIXED (one that passed), then simulator, testbench, test, seed and rc. The
    run's log and data file lie beside it, named after test and seed.
    """
    runs = []
    problems = []
    builds = {}
    for result in results:
        folder = os.path.dirname(result)
        if folder not in builds:
            stamp = os.path.join(folder, "build.stamp")
            state = "missing"
            if os.path.isfile(stamp):
                with open(stamp) as handle:
                    state = handle.read().strip()
            builds[folder] = state
            bench = os.path.basename(folder)
            if state == "missing":
                problems.append(f"{bench}: no build record")
            elif state != "ok":
                problems.append(f"{bench}: build {state}, see {os.path.join(folder, 'build.log')}")
        if not os.path.isfile(result):
            problems.append(f"{result}: the run reported no result")
            continue
        with open(result) as handle:
            fields = handle.read().split()
        if len(fields) < 5:
            problems.append(f"{result}: unreadable result line")
            continue
        verdict, _, bench, test, seed = fields[:5]
        stem = os.path.join(folder, f"{test}.{seed}")
        runs.append(
            {
                "bench": bench,
                "test": test,
                "seed": seed,
                "passed": verdict in ("PASS", "FIXED"),
                "known": verdict == "KNOWN",
                "data": stem + ".dat" if os.path.isfile(stem + ".dat") else None,
                "log": stem + ".log",
            }
        )
    return runs, problems


def newest_source(root):
    """The newest RTL or testbench source, to catch data older than the code."""
    newest = (0.0, None)
    for folder in ("rtl", "dv"):
        for base, _, files in os.walk(os.path.join(root, folder)):
            for name in files:
                if name.endswith(SOURCE_SUFFIXES) or name == "tests.txt":
                    path = os.path.join(base, name)
                    newest = max(newest, (os.path.getmtime(path), path))
    return newest


def parse_point(text):
    body = text[text.index("'") + 1 : text.rindex("'")]
    count = int(text[text.rindex("'") + 1 :])
    fields = {}
    for item in body.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields, count


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if text.startswith("C '"):
                points.append(parse_point(text.rstrip("\n")))
    return points


def source_lines(fields):
    spans = fields.get("S")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def relative(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


# Exclusions


def synthesis_off_lines(path):
    """Lines inside `ifndef SYNTHESIS, up to its `else or `endif."""
    lines = set()
    depth = 0
    stack = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            word = text.strip()
            if word.startswith("`ifdef") or word.startswith("`ifndef"):
                stack.append(word.split()[:2] == ["`ifndef", "SYNTHESIS"])
                depth += stack[-1]
            elif word.startswith("`else") or word.startswith("`elsif"):
                if stack and stack[-1]:
                    depth -= 1
                    stack[-1] = False
            elif word.startswith("`endif") and stack:
                depth -= stack.pop()
            if depth > 0:
                lines.add(number)
    return lines


def read_exclusions(path, root):
    rules = []
    errors = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 3)
            where = f"{path}:{number}"
            if len(fields) < 4 or len(fields[3].split()) < 3:
                errors.append(f"{where}: needs file, lines, kind and a written reason")
                continue
            pattern, span, kind, reason = fields
            if kind not in KINDS:
                errors.append(f"{where}: kind must be one of {', '.join(KINDS)}")
                continue
            files = sorted(glob.glob(os.path.join(root, pattern)))
            files = [relative(name, root) for name in files]
            if not files:
                errors.append(f"{where}: {pattern} matches no file")
                continue
            lines = {}
            for name in files:
                if span == "SYNTHESIS":
                    lines[name] = synthesis_off_lines(os.path.join(root, name))
                elif re.fullmatch(r"\d+(-\d+)?", span):
                    first, _, last = span.partition("-")
                    lines[name] = set(range(int(first), int(last or first) + 1))
                else:
                    errors.append(f"{where}: lines must be N, N-M or SYNTHESIS")
                    break
            else:
                rules.append(
                    {"where": where, "pattern": pattern, "span": span, "kind": kind,
                     "reason": reason, "lines": lines, "used": {"line": 0, "branch": 0}}
                )
    return rules, errors


def excluded(rules, name, line, kind):
    for rule in rules:
        if rule["kind"] in (kind, "all") and line in rule["lines"].get(name, ()):
            rule["used"][kind] += 1
            return True
    return False


# Coverage of the RTL


def unit_of(name):
    parts = name.split(os.sep)
    return parts[1] if len(parts) > 2 else "top_level"


def rtl_coverage(points, root, rules):
    """Merges instances by source position and counts lines and branches."""
    merged = defaultdict(int)
    spans = {}
    for fields, count in points:
        if fields.get("t") not in ("line", "branch"):
            continue
        name = relative(fields["f"], root)
        if not name.startswith("rtl" + os.sep):
            continue
        key = (name, int(fields["l"]), fields.get("n"), fields["t"], fields.get("o"))
        merged[key] += count
        spans[key] = source_lines(fields)

    line_hits = defaultdict(int)
    branches = {}
    for key, count in merged.items():
        name, line, _, kind, what = key
        for number in spans[key]:
            line_hits[(name, number)] += count
        # A case item is a branch although Verilator files it as a line point
        if kind == "branch" or what == "case":
            branches[key] = count

    stats = defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0]})
    missed = []
    for (name, number), count in sorted(line_hits.items()):
        if excluded(rules, name, number, "line"):
            continue
        entry = stats[name]["lines"]
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            missed.append(f"{name}:{number} line")
    for key, count in sorted(branches.items()):
        name, line, column, _, what = key
        if excluded(rules, name, line, "branch"):
            continue
        entry = stats[name]["branches"]
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            missed.append(f"{name}:{line}:{column} {what}")
    return stats, missed


def percent(hit, total):
    return 100.0 * hit / total if total else None


def show(hit, total):
    value = percent(hit, total)
    return "-" if value is None else f"{value:5.1f}% {hit:>6}/{total:<6}"


# Cover points


def database_covers(points, root):
    covers = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind not in ("user", "covergroup"):
            continue
        name = relative(fields.get("f", "?"), root)
        if kind == "covergroup":
            label = f"{name}:{fields.get('l')} {fields.get('h')}"
        else:
            label = f"{name}:{fields.get('l')} {fields.get('h')} {fields.get('o')}"
        covers[label] += count
    return covers


def plan_points(path):
    """Cover point names from the list table under the Cover points heading."""
    if not path or not os.path.isfile(path):
        return []
    with open(path) as handle:
        text = handle.read()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", text, re.M | re.S)
    if not match:
        return []
    names = []
    rows = re.split(r"^\s*\* - ", match.group(1), flags=re.M)[1:]
    for row in rows:
        first = re.split(r"\n\s*- ", row)[0]
        names.append(" ".join(first.split()))
    return names[1:] if names and names[0] == "Cover point" else names


def plan_counters(runs):
    counters = defaultdict(int)
    for run in runs:
        if run["bench"] != "top" or not run["passed"] or not os.path.isfile(run["log"]):
            continue
        with open(run["log"], errors="replace") as handle:
            for text in handle:
                if not text.startswith("cover:"):
                    continue
                for value, label in re.findall(r"(\d+) ([A-Za-z][A-Za-z ]*[a-z])", text):
                    counters[label] += int(value)
                attempts = re.search(r"(\d+)/(\d+)/(\d+) failed attempts 1/2/3", text)
                if attempts:
                    for index in range(3):
                        counters[f"failed attempts {index + 1}"] += int(attempts.group(index + 1))
    return counters


# Report


def main():
    args = parse_args()
    root = os.getcwd()
    failures = []

    runs, problems = collect_runs(args.results)
    failures.extend(problems)
    source_time, source = newest_source(root)
    for run in runs:
        label = f"{run['bench']} {run['test']} {run['seed']}"
        if run["known"]:
            print(f"coverage: {label} is a known failure and adds no data")
            continue
        if not run["passed"]:
            failures.append(f"{label}: test failed, see {run['log']}")
        elif not run["data"]:
            failures.append(f"{label}: passed but wrote no coverage data")
        elif os.path.getmtime(run["data"]) < source_time:
            failures.append(f"{label}: data is older than {relative(source, root)}, run make test again")

    used = [run["data"] for run in runs if run["passed"] and run["data"]]
    merged = os.path.join(args.build, "merged.dat")
    if used:
        subprocess.run([args.verilator_coverage, "--write", merged] + used, check=True)
        subprocess.run(
            [args.verilator_coverage, "--annotate", os.path.join(args.build, "annotated"),
             "--annotate-min", "1", "--annotate-all", merged],
            check=True, stdout=subprocess.DEVNULL,
        )
        points = read_points(merged)
    else:
        failures.append("no passing run wrote coverage data")
        points = []

    rules, errors = read_exclusions(args.exclusions, root)
    failures.extend(errors)
    stats, missed = rtl_coverage(points, root, rules)

    # Per unit and total
    units = defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0]})
    for name, entry in stats.items():
        for group in (unit_of(name), "total"):
            for kind in ("lines", "branches"):
                units[group][kind][0] += entry[kind][0]
                units[group][kind][1] += entry[kind][1]

    passed = sum(run["passed"] for run in runs)
    print(f"coverage: {passed} of {len(runs)} runs passed, {len(used)} merged into {merged}")
    print(f"{'unit':<12} {'lines':<22} {'branches':<22} verdict")
    for group in sorted(units, key=lambda name: (name == "total", name)):
        entry = units[group]
        low = [
            kind for kind in ("lines", "branches")
            if entry[kind][1] and percent(*entry[kind]) < args.target
        ]
        verdict = "below " + " and ".join(low) if low else "met"
        if low:
            failures.append(f"{group}: {' and '.join(low)} under {args.target:g}%")
        print(f"{group:<12} {show(*entry['lines']):<22} {show(*entry['branches']):<22} {verdict}")

    with open(os.path.join(args.build, "files.txt"), "w") as handle:
        for name in sorted(stats):
            entry = stats[name]
            handle.write(f"{name} lines {show(*entry['lines'])} branches {show(*entry['branches'])}\n")
    with open(os.path.join(args.build, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")
    print(f"coverage: per file in {args.build}/files.txt, missed points in {args.build}/missed.txt")

    # Packages and pure wiring carry no points, but a unit file here may be one
    # that no testbench compiles
    pointless = [
        name for name in sorted(glob.glob("rtl/**/*.sv", recursive=True))
        if os.path.normpath(name) not in stats
        and not any(os.path.normpath(name) in rule["lines"] for rule in rules if rule["span"] != "SYNTHESIS")
    ]
    if pointless:
        print(f"coverage: RTL files with no line or branch point: {' '.join(pointless)}")

    # Exclusions
    for rule in rules:
        used = rule["used"]
        note = "matches no point" if not any(used.values()) else \
            f"excludes {used['line']} lines and {used['branch']} branches"
        print(f"coverage: exclusion {rule['where']} ({rule['pattern']} {rule['span']}) {note}")

    # Cover points in the database
    covers = database_covers(points, root)
    hit = [label for label, count in covers.items() if count]
    print(f"cover points in the database: {len(hit)} of {len(covers)} hit")
    for label in sorted(covers):
        if not covers[label]:
            print(f"  not hit: {label}")

    # Cover points of the test plan
    names = plan_points(args.test_plan)
    counters = plan_counters(runs)
    if not names:
        failures.append(f"no cover points found in {args.test_plan}")
    print(f"test plan cover points ({len(names)}), summed over the passing top-level runs:")
    for name in names:
        labels = PLAN_COUNTERS.get(name)
        if not labels:
            state = "no counter is known for this point"
        else:
            values = [f"{label} {counters.get(label, 0)}" for label in labels]
            state = ("hit: " if all(counters.get(label) for label in labels) else "NOT HIT: ") + ", ".join(values)
        if not state.startswith("hit"):
            failures.append(f"test plan cover point not hit: {name}")
        print(f"  {name}: {state}")

    if failures:
        print(f"make coverage: FAILED ({len(failures)} reasons)")
        for reason in failures:
            print(f"  {reason}")
        return 1
    print("make coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
