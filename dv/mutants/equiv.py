#!/usr/bin/env python3
"""Prove a mutant equivalent to the unchanged RTL with eqy."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

sys.dont_write_bytecode = True
from draw import read_table  # noqa: E402
from run import apply, copy_tree  # noqa: E402


def file_list(root, unit):
    """Package, macro models, common blocks and the unit's own list, in compile order."""
    files = ["rtl/cbg_pkg.sv"]
    for listing in (root / "rtl/common/macros.f", root / "rtl/common/common.f",
                    root / "rtl" / unit / f"{unit}.f"):
        for line in listing.read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            if line and line not in files:
                files.append(line)
    return files


def descendants(pid):
    """Every process below pid, since eqy starts its yosys runs in groups of their own."""
    children = {}
    for entry in Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                parent = int((entry / "stat").read_text().rsplit(")", 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                continue
            children.setdefault(parent, []).append(int(entry.name))
    found = []
    pending = [pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    root = Path(".").resolve()
    rows = {row["id"]: row for row in read_table(Path(args.table))}
    if args.id not in rows:
        sys.exit(f"equiv: {args.id} is not in {args.table}")
    row = rows[args.id]
    # The unit's top module sets the type parameters of the mutated module
    module = re.search(r"^module\s+(\w+)", (root / row["file"]).read_text(), re.MULTILINE).group(1)
    top = f"cbg_{row['unit']}"

    work = Path(args.build).resolve() / args.id
    gate = work / "gate"
    copy_tree(root, gate)
    apply(gate, row)
    files = file_list(root, row["unit"])

    def script(base):
        paths = " ".join(str(base / name) for name in files)
        return (f"read_slang -DSYNTHESIS --top {top} {paths}\nhierarchy -top {top}\n"
                f"blackbox =* ={top} %d =*{module}* %d\nprep -top {top}\n")

    # Every other module is unchanged, so it is a black box on both sides.
    # Registers keep their names, so each partition is proved between
    # matched registers.
    config = work / f"{args.id}.eqy"
    config.write_text(
        f"[gold]\n{script(root)}\n[gate]\n{script(gate)}\n"
        "[strategy sat]\nuse sat\ndepth 5\n"
    )
    output = work / "eqy"
    if output.exists():
        shutil.rmtree(output)
    command = ["eqy", "-f", str(config), "-d", str(output)]
    # Own process group, so a time-out also ends the yosys runs below eqy
    log = work / "eqy.log"
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   env={**os.environ, "TMPDIR": "/tmp"}, start_new_session=True)
        try:
            returncode = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            for child in descendants(process.pid):
                try:
                    os.kill(child, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            print(f"{args.id} FAIL: eqy ran past {args.timeout} s")
            sys.exit(1)
    passed = returncode == 0 and "Successfully proved designs equivalent" in log.read_text()
    print(f"{args.id} {'PASS' if passed else 'FAIL'}: {module} in {top}, log in {log}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
