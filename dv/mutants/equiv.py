#!/usr/bin/env python3
"""Prove a mutant equivalent to the unchanged RTL with eqy, at the ports of the mutated module."""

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

PROOFS = Path("dv/mutants/proofs")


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


def run_limited(command, log, timeout, cwd=None):
    """Run in a process group of its own, so that a time-out ends everything below."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   env={**os.environ, "TMPDIR": "/tmp"}, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            for child in descendants(process.pid):
                try:
                    os.kill(child, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def elaborated_name(work, read, module):
    """Name that the front end gives the one instance of the mutated module."""
    script = work / "names.ys"
    script.write_text(f"{read}\nls\n")
    log = work / "names.log"
    if run_limited(["yosys", "-s", str(script)], log, 300) != 0:
        sys.exit(f"equiv: the front end does not read the design, see {log}")
    names = re.findall(rf"^\s+({re.escape(module)}\$\S+)$", log.read_text(), re.MULTILINE)
    if len(names) != 1:
        sys.exit(f"equiv: {len(names)} instances of {module}, need exactly one")
    return names[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--depth", type=int, default=2,
                        help="induction depth of a second try for partitions that depth 2 leaves unproved")
    args = parser.parse_args()

    root = Path(".").resolve()
    rows = {row["id"]: row for row in read_table(Path(args.table))}
    if args.id not in rows:
        sys.exit(f"equiv: {args.id} is not in {args.table}")
    row = rows[args.id]
    module = re.search(r"^module\s+(\w+)", (root / row["file"]).read_text(), re.MULTILINE).group(1)
    top = f"cbg_{row['unit']}"

    # The proof file binds a mask onto each output port whose readers look at
    # it only under a condition. The masked copy replaces the port.
    harness = root / PROOFS / f"{args.id}.sv"
    if not harness.is_file():
        sys.exit(f"equiv: {harness} is missing")
    text = harness.read_text()
    masked = re.findall(r"\bu_mask_(\w+)\s*\(", text)

    # The signals of each read condition must not cut the masked cone, or
    # the proof would take them as free and lose what they say about the op
    conditions = " ".join(re.findall(r"\.read\s*\(([^;]*?)\),\s*\.data", text, re.DOTALL))
    amended = sorted(set(re.findall(r"\b([a-z]\w*)\b", conditions)))

    work = Path(args.build).resolve() / args.id
    gate = work / "gate"
    copy_tree(root, gate)
    apply(gate, row)
    files = file_list(root, row["unit"])
    proof_files = [root / PROOFS / "port_mask.sv", harness]

    def read(base):
        paths = " ".join([str(base / name) for name in files] + [str(path) for path in proof_files])
        return f"read_slang -DSYNTHESIS --keep-hierarchy --top {top} {paths}"

    name = elaborated_name(work, read(root), module)

    # The unit's top sets the type parameters, and then the mutated module
    # becomes the top under a plain name, since eqy's make files take no $.
    # Its own submodules are black boxes. Only ports, register outputs and
    # the pins of black boxes keep their names, so eqy matches exactly those
    # and every cone between them is proved whole.
    def script(base):
        lines = [
            read(base),
            f"hierarchy -top {name}",
            f"rename {name} mutant_top",
            "blackbox =* =mutant_top %d =mutant_port_mask* %d",
            "proc",
            "flatten",
        ]
        for port in masked:
            lines.append(f"select -assert-count 1 w:u_mask_{port}.seen")
            lines.append(f"expose w:u_mask_{port}.seen")
            lines.append(f"delete -port w:{port}")
        lines += [
            "prep -top mutant_top",
            "opt_clean",
            "select -set registers t:$*dff* %x:+[Q] w:* %i",
            "select -set pins t:cbg_* %x w:* %i",
            "rename -hide w:* x:* %d @registers %d @pins %d",
            "opt_clean",
        ]
        return "\n".join(lines) + "\n"

    config = work / f"{args.id}.eqy"
    config.write_text(
        f"[gold]\n{script(root)}\n[gate]\n{script(gate)}\n"
        "[partition *]\n" + "".join(f"amend {signal}\n" for signal in amended) +
        "\n[strategy sby]\nuse sby\nengine smtbmc bitwuzla\ndepth 2\n" +
        (f"\n[strategy deep]\nuse sby\nengine smtbmc bitwuzla\ndepth {args.depth}\n" if args.depth > 2 else "")
    )
    output = work / "eqy"
    if output.exists():
        shutil.rmtree(output)
    log = work / "eqy.log"
    command = ["eqy", "-j", str(args.jobs), "-f", str(config), "-d", str(output)]
    returncode = run_limited(command, log, args.timeout)
    if returncode is None:
        print(f"{args.id} FAIL: eqy ran past {args.timeout} s")
        sys.exit(1)
    passed = returncode == 0 and "Successfully proved designs equivalent" in log.read_text()

    # A masked port that eqy did not match would make the proof vacuous
    matched = (output / "matched.ids").read_text() if (output / "matched.ids").is_file() else ""
    for port in masked:
        if f"u_mask_{port}.seen" not in matched:
            print(f"{args.id}: the masked {port} was not compared")
            passed = False
    print(f"{args.id} {'PASS' if passed else 'FAIL'}: {module} with "
          f"{', '.join(masked) or 'no port'} masked, log in {log}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
