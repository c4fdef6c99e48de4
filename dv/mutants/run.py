#!/usr/bin/env python3
"""Apply each active mutant to a copy of the tree and run the test named for it."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

# Keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
from draw import COLUMNS, read_table  # noqa: E402

# Outcomes that fail the run
FAILING = {"survived", "timeout", "line-gone", "ambiguous", "test-gone", "no-baseline"}


def read_list(path):
    entries = []
    if path.is_file():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line)
    return entries


def read_waivers(path):
    """One waiver a line: id, reason and equivalence argument, tab separated."""
    waivers = {}
    problems = []
    if path.is_file():
        for line in path.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("\t")]
            if len(fields) != 3 or not all(fields):
                problems.append(f"waiver needs an id, a reason and an argument: {line}")
                continue
            waivers[fields[0]] = fields[1]
    if len(waivers) > 2:
        problems.append(f"{len(waivers)} waivers, at most 2 are allowed")
    return waivers, problems


def tb_dir(testbench):
    return Path("dv/top") if testbench == "top" else Path("dv/unit") / testbench


def test_args(root, row):
    """Extra plusargs of the row's test, from the tests.txt line with its name and seed."""
    path = root / tb_dir(row["testbench"]) / "tests.txt"
    if path.is_file():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and fields[0] == row["test"] and fields[1] == row["seed"]:
                return fields[2:]
    return None


def occurrences(root, row):
    path = root / row["file"]
    if not path.is_file():
        return 0
    return path.read_text().split("\n").count(row["old"])


def copy_tree(source, destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(source / folder, destination / folder, symlinks=True)


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().split("\n")
    found = [index for index, line in enumerate(lines) if line == row["old"]]
    if len(found) != 1:
        raise RuntimeError(f"{row['id']}: old text found {len(found)} times in {row['file']}")
    lines[found[0]] = row["new"]
    path.write_text("\n".join(lines))


def run_command(command, cwd, log, timeout):
    """Run in its own process group, so a time-out ends exactly what we started."""
    with open(log, "w") as handle:
        process = subprocess.Popen(
            command,
            cwd=cwd,
            stdout=handle,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


class Runner:
    def __init__(self, args):
        self.args = args
        self.root = Path(args.root).resolve()
        self.build = Path(args.build).resolve()

    def command(self, template, row, args=()):
        """Fill a command template of mutants.mk with the row's testbench and test."""
        testbench = row["testbench"]
        plusargs = [f"+test={row['test']}", f"+seed={row['seed']}", *args]
        if testbench == "top" and self.args.random_state:
            plusargs = [self.args.random_state.format(seed=row["seed"]), *plusargs]
        text = template.format(
            files=tb_dir(testbench) / "files.f",
            top=f"tb_{testbench}",
            seed=row["seed"],
            args=" ".join(plusargs),
        )
        return ["bash", "-c", text]

    def check(self, copy, row, out):
        """Lint the full configuration, then compile the testbench without running it.

        Returns None when both pass, else the outcome and its reason."""
        rc = run_command(["bash", "-c", self.args.lint], copy, out / "lint.log",
                         self.args.build_timeout)
        if rc is None:
            return "timeout", f"lint ran past {self.args.build_timeout} s"
        if rc != 0:
            return "no-build", "lint refuses the copy, see lint.log"
        rc = run_command(self.command(self.args.compile, row), copy, out / "compile.log",
                         self.args.build_timeout)
        if rc is None:
            return "timeout", f"compile ran past {self.args.build_timeout} s"
        if rc != 0:
            return "no-build", "the testbench does not compile, see compile.log"
        return None

    def run_test(self, copy, row, out, args):
        log = out / "test.log"
        rc = run_command(self.command(self.args.simulate, row, args), copy, log,
                         self.args.timeout)
        if rc is None:
            return "timeout", f"no result after {self.args.timeout} s"
        text = log.read_text(errors="replace")
        passed = rc == 0 and re.search(r"^TEST PASSED$", text, re.MULTILINE)
        if passed:
            return "passed", ""
        reason = next(
            (
                line.strip()
                for line in text.splitlines()
                if re.search(r"\b(error|fatal|assert\w*|watchdog|mismatch)\b", line, re.IGNORECASE)
                and not re.search(r"\bwarning\b", line, re.IGNORECASE)
            ),
            f"exit code {rc}",
        )
        return "failed", reason[:100]

    def baseline(self, rows):
        """Check an unchanged copy once and run every named test on it."""
        copy = self.build / "baseline"
        copy_tree(self.root, copy)

        def one_test(row):
            out = copy / "out" / row["testbench"] / f"{row['test']}.{row['seed']}"
            out.mkdir(parents=True, exist_ok=True)
            problem = self.check(copy, row, out)
            if problem:
                return f"{problem[0]}: {problem[1]}"
            outcome, reason = self.run_test(copy, row, out, test_args(copy, row) or [])
            return "" if outcome == "passed" else f"{outcome}: {reason}"

        tests = {}
        for row in rows:
            tests.setdefault((row["testbench"], row["test"], row["seed"]), row)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(self.args.jobs, 1)) as pool:
            return dict(zip(tests, pool.map(one_test, tests.values())))

    def mutant(self, row):
        copy = self.build / row["id"]
        out = copy / "out"
        copy_tree(self.root, copy)
        apply(copy, row)
        out.mkdir()
        args = test_args(copy, row)
        if args is None:
            return "test-gone", f"{row['test']} {row['seed']} not in tests.txt"
        started = time.monotonic()
        problem = self.check(copy, row, out)
        if problem:
            return problem
        outcome, reason = self.run_test(copy, row, out, args)
        elapsed = time.monotonic() - started
        if outcome == "passed":
            return "survived", f"{elapsed:.0f} s"
        if outcome == "timeout":
            return "timeout", reason
        return "killed", reason


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--active", default="dv/mutants/active_units.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=300, help="seconds a test may run")
    parser.add_argument("--build-timeout", type=int, default=300, help="seconds a check may run")
    parser.add_argument("--lint", required=True, help="lint command of the full configuration")
    parser.add_argument("--compile", required=True,
                        help="compile-only command, with {files} and {top}")
    parser.add_argument("--simulate", required=True,
                        help="compile and run command, with {files}, {top}, {seed} and {args}")
    parser.add_argument("--random-state", default="",
                        help="options of a random start state for top-level tests, with {seed}")
    parser.add_argument("--only", nargs="*", help="run these ids only")
    parser.add_argument("--record", action="store_true", help="write the outcomes into the status column")
    args = parser.parse_args()

    # An empty command would pass every copy, so refuse it
    for option in ("lint", "compile", "simulate"):
        if not getattr(args, option).strip():
            sys.exit(f"mutants: the --{option} command is empty")
    if "{top}" not in args.compile or "{args}" not in args.simulate:
        sys.exit("mutants: the compile and simulate commands need {top} and {args}")

    root = Path(args.root)
    table = Path(args.table)
    if not table.is_file():
        sys.exit(f"mutants: {table} is missing")
    rows = read_table(table)
    active = set(read_list(Path(args.active)))
    waivers, problems = read_waivers(Path(args.waivers))
    for problem in problems:
        print(f"mutants: {problem}", file=sys.stderr)
    if not rows:
        print(f"mutants: {table} has no rows", file=sys.stderr)
    if not active:
        print(f"mutants: no active units in {args.active}", file=sys.stderr)

    outcome = {}
    detail = {}
    runnable = []
    for row in rows:
        if len(row) != len(COLUMNS):
            sys.exit(f"mutants: row {row.get('id')} has {len(row)} fields, not {len(COLUMNS)}")
        if args.only and row["id"] not in args.only:
            continue
        count = occurrences(root, row)
        if row["unit"] not in active:
            outcome[row["id"]] = "inactive"
            detail[row["id"]] = "" if count == 1 else "line gone" if count == 0 else "old text is not unique"
        elif count == 0:
            outcome[row["id"]] = "line-gone"
            detail[row["id"]] = f"old text not in {row['file']}"
        elif count > 1:
            outcome[row["id"]] = "ambiguous"
            detail[row["id"]] = f"old text found {count} times in {row['file']}"
        else:
            runnable.append(row)

    runner = Runner(args)
    runner.build.mkdir(parents=True, exist_ok=True)
    baseline = runner.baseline(runnable) if runnable else {}
    to_run = []
    for row in runnable:
        problem = baseline[(row["testbench"], row["test"], row["seed"])]
        if problem:
            outcome[row["id"]] = "no-baseline"
            detail[row["id"]] = f"unchanged design {problem}"
        else:
            to_run.append(row)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {pool.submit(runner.mutant, row): row for row in to_run}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                result, reason = future.result()
            except RuntimeError as error:
                result, reason = "ambiguous", str(error)
            if result == "survived" and row["id"] in waivers:
                result, reason = "waived", waivers[row["id"]]
            outcome[row["id"]] = result
            detail[row["id"]] = reason
            print(f"{row['id']} {result}", flush=True)

    # Result table
    lines = ["id\tunit\tclass\toperator\ttest\toutcome\tdetail"]
    for row in rows:
        if row["id"] not in outcome:
            continue
        test = f"{row['testbench']}/{row['test']}:{row['seed']}"
        lines.append("\t".join([row["id"], row["unit"], row["class"], row["operator"], test,
                                outcome[row["id"]], detail[row["id"]]]))
    (runner.build / "results.tsv").write_text("\n".join(lines) + "\n")
    widths = [max(len(line.split("\t")[i]) for line in lines) for i in range(6)]
    for line in lines:
        fields = line.split("\t")
        print("  ".join(field.ljust(widths[i]) for i, field in enumerate(fields[:6])) + "  " + fields[6])

    counts = {}
    for result in outcome.values():
        counts[result] = counts.get(result, 0) + 1
    for row in rows:
        if outcome.get(row["id"]) == "no-build":
            print(f"{row['id']} does not build, so its row may leave the table")
        if outcome.get(row["id"]) == "inactive" and detail[row["id"]]:
            print(f"{row['id']} (inactive): {detail[row['id']]}")
    others = ", ".join(f"{counts[key]} {key}" for key in sorted(counts)
                       if key not in ("killed", "survived"))
    summary = f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived"
    print(summary + (f" ({others})" if others else ""))
    passed = sum(counts.get(key, 0) for key in ("killed", "waived"))
    failed = sum(count for key, count in counts.items() if key in FAILING)
    print(f"{passed} passed, {failed} failed")

    ran = sum(counts.get(key, 0) for key in ("killed", "survived", "waived", "timeout", "no-build"))
    if ran == 0:
        print("mutants: no active mutant was run", file=sys.stderr)
    if args.record:
        recorded = []
        for line in table.read_text().split("\n"):
            fields = line.split("\t")
            if len(fields) == len(COLUMNS) and fields[0] in outcome and outcome[fields[0]] != "inactive":
                fields[-1] = outcome[fields[0]]
            recorded.append("\t".join(fields))
        table.write_text("\n".join(recorded))

    failed = problems or ran == 0 or any(result in FAILING for result in outcome.values())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
