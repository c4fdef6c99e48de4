#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

UNITS = [
    "sq_fetch",
    "prp_dma",
    "chunk_buf",
    "sha_farm",
    "inflight",
    "index",
    "meta_cache",
    "map_ref",
    "backend",
    "cq_post",
    "qos",
]

COLUMNS = [
    "id",
    "unit",
    "file",
    "line",
    "old",
    "new",
    "operator",
    "class",
    "testbench",
    "test",
    "seed",
    "status",
]

KNOWN_FAILURES = Path("dv/known_failures.txt")
LEFT_MARK = "# left, "

DECLARATION_WORDS = {
    "module",
    "package",
    "import",
    "parameter",
    "localparam",
    "typedef",
    "input",
    "output",
    "inout",
    "logic",
    "wire",
    "reg",
    "bit",
    "byte",
    "int",
    "integer",
    "genvar",
    "function",
    "task",
    "struct",
    "enum",
    "union",
}

STATEMENT_WORDS = {
    "assign",
    "return",
    "else",
    "begin",
    "end",
    "if",
    "case",
    "casez",
    "unique",
    "unique0",
    "priority",
    "for",
    "foreach",
    "while",
    "default",
    "always",
    "always_ff",
    "always_comb",
    "always_latch",
    "generate",
    "endgenerate",
    "endcase",
    "endfunction",
    "endmodule",
    "endpackage",
    "initial",
    "final",
}

ASSERTION_WORDS = re.compile(r"^\s*(\w+\s*:\s*)?(assert|assume|cover|restrict)\b")

CONTROL_WORDS = {
    "valid", "ready", "req", "request", "grant", "gnt", "ack", "take", "want",
    "busy", "full", "empty", "state", "count", "cnt", "counter", "ptr",
    "pointer", "head", "tail", "credit", "credits", "pending", "done", "last",
    "first", "fire", "stall", "push", "pop", "en", "enable", "hit", "miss",
    "decide", "keep", "step", "finish", "start", "follow", "waiting", "left",
    "idx", "index", "sel", "select", "wr", "rd", "retry",
    "phase", "timer", "level", "avail", "alloc", "free", "lock", "flush",
    "accept", "issue", "wait", "hold", "active", "match", "wrap",
    "tokens", "deficit", "slot", "slots", "beat", "beats", "outstanding", "inflight",
}


def mask_line(text):
    """Blank comments and string contents, keeping character positions."""
    chars = list(text)
    index = 0
    in_string = False
    while index < len(chars):
        char = chars[index]
        if in_string:
            if char == "\\":
                chars[index] = " "
                if index + 1 < len(chars):
                    chars[index + 1] = " "
                index += 2
                continue
            if char == '"':
                in_string = False
            else:
                chars[index] = " "
        elif char == '"':
            in_string = True
        elif text.startswith("//", index):
            for position in range(index, len(chars)):
                chars[position] = " "
            break
        index += 1
    return "".join(chars)


class Scanner:
    """Walks a file and yields (number, text, code, region) per line."""

    def __init__(self, lines):
        self.lines = lines

    def walk(self):
        in_block_comment = False
        condition_stack = []
        declaration_open = False
        declaration_depth = 0
        module_open = False
        module_seen_paren = False
        assertion_open = False
        parameter_depth = None
        depth = 0
        for number, text in enumerate(self.lines, start=1):
            code = text
            if in_block_comment:
                end = code.find("*/")
                if end < 0:
                    yield number, text, "", "comment"
                    continue
                code = " " * (end + 2) + code[end + 2:]
                in_block_comment = False
            while True:
                start = mask_line(code).find("/*")
                if start < 0:
                    break
                end = code.find("*/", start + 2)
                if end < 0:
                    code = code[:start]
                    in_block_comment = True
                    break
                code = code[:start] + " " * (end + 2 - start) + code[end + 2:]
            code = mask_line(code)
            stripped = code.strip()

            # Preprocessor branches
            directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
            if directive:
                word, name = directive.groups()
                if word in ("ifdef", "ifndef"):
                    condition_stack.append([word, name, False])
                elif word in ("else", "elsif") and condition_stack:
                    condition_stack[-1][2] = True
                elif word == "endif" and condition_stack:
                    condition_stack.pop()
                yield number, text, code, "directive"
                continue
            checker_only = any(
                (word == "ifndef" and name == "SYNTHESIS" and not in_else)
                or (word == "ifdef" and name == "SYNTHESIS" and in_else)
                for word, name, in_else in condition_stack
            )

            if not stripped:
                yield number, text, code, "blank"
                continue

            region = "logic"
            line_start_depth = depth
            opens = code.count("(") + code.count("[") + code.count("{")
            closes = code.count(")") + code.count("]") + code.count("}")
            depth_after = depth + opens - closes

            if checker_only:
                region = "checker"
            elif assertion_open or ASSERTION_WORDS.match(code):
                region = "checker"
                assertion_open = not self.ends_statement(code, depth_after)
            elif module_open or declaration_open:
                region = "declaration"
            elif parameter_depth is not None:
                region = "declaration"
            else:
                first = re.match(r"\s*([A-Za-z_]\w*)", code)
                word = first.group(1) if first else ""
                if word in ("module", "interface", "program"):
                    module_open = True
                    module_seen_paren = False
                    region = "declaration"
                elif word in DECLARATION_WORDS or (
                    line_start_depth == 0 and self.looks_declared(code)
                ):
                    declaration_open = True
                    declaration_depth = line_start_depth
                    region = "declaration"
                elif re.match(r"\s*[A-Za-z_][\w:]*\s*#\s*\(", code):
                    parameter_depth = line_start_depth
                    region = "declaration"

            # Close open declarations
            if module_open:
                if "(" in code:
                    module_seen_paren = True
                if module_seen_paren and depth_after == 0 and ";" in code:
                    module_open = False
            elif declaration_open and region == "declaration":
                if depth_after <= declaration_depth and ";" in code:
                    declaration_open = False
                elif re.search(r"\)\s*;", code) and depth_after <= declaration_depth:
                    declaration_open = False
            if parameter_depth is not None and region == "declaration":
                head = re.search(r"#\s*\(", code)
                tail = code[head.end():] if head else code
                if depth_after <= parameter_depth + 1 and re.search(r"\)\s*\w+\s*\(", tail + " "):
                    parameter_depth = None
                elif depth_after <= parameter_depth:
                    parameter_depth = None

            depth = max(depth_after, 0)
            yield number, text, code, region

    @staticmethod
    def ends_statement(code, depth_after):
        return depth_after <= 0 and code.rstrip().endswith(";")

    @staticmethod
    def looks_declared(code):
        match = re.match(
            r"\s*([A-Za-z_]\w*(?:::\w+)?)(?:\s+|\s*(?:\[[^\]]*\]\s*)+)"
            r"(?:(?:signed|unsigned)\s+)?(?:\[[^\]]*\]\s*)*([A-Za-z_]\w*)\b\s*(.?)",
            code,
        )
        if not match:
            return False
        type_name, name, after = match.groups()
        if type_name in STATEMENT_WORDS or name in STATEMENT_WORDS:
            return False
        return after in (";", ",", "[", "=", "")


# Operators: each returns a list of (column, old, new) edits on the masked code


def find_all(pattern, code):
    return [(match.start(), match.group(0)) for match in re.finditer(pattern, code)]


def assignment_columns(code):
    """Columns of a nonblocking '<=' that starts a statement."""
    columns = set()
    pattern = (
        r"(?:^|\b(?:begin|else)\b|\)\s|:\s)\s*[A-Za-z_][\w.]*(?:\[[^\]]*\])*"
        r"(?:\.[\w]+(?:\[[^\]]*\])*)*\s*(<=)"
    )
    for match in re.finditer(pattern, code):
        columns.add(match.start(1))
    return columns


def site_equality(code):
    sites = []
    for column, text in find_all(r"(?<![=!<>])==(?!=)", code):
        sites.append((column, "==", "!="))
    for column, text in find_all(r"!=(?!=)", code):
        sites.append((column, "!=", "=="))
    return sites


def site_relation(code):
    sites = []
    assigns = assignment_columns(code)
    for match in re.finditer(r"(?<![<>=!|-])(<=|>=|<|>)(?![<>=])", code):
        column = match.start()
        text = match.group(0)
        if column in assigns:
            continue
        if text == "<":
            sites.append((column, "<", "<="))
        elif text == "<=":
            sites.append((column, "<=", "<"))
        elif text == ">":
            sites.append((column, ">", ">="))
        else:
            sites.append((column, ">=", ">"))
    return sites


def site_logical(code):
    sites = []
    for column, text in find_all(r"&&", code):
        sites.append((column, "&&", "||"))
    for column, text in find_all(r"\|\|", code):
        sites.append((column, "||", "&&"))
    return sites


def site_bitwise(code):
    sites = []
    for column, text in find_all(r"(?<![&~])&(?![&=])", code):
        sites.append((column, "&", "|"))
    for column, text in find_all(r"(?<![|~])\|(?![|=\-])", code):
        sites.append((column, "|", "&"))
    for column, text in find_all(r"(?<![~])\^(?![~=])", code):
        sites.append((column, "^", "|"))
    return sites


def site_arithmetic(code):
    sites = []
    for match in re.finditer(r"[+\-]", code):
        column = match.start()
        following = code[column + 1:column + 2]
        previous = code[column - 1:column] if column else ""
        if following in ("+", "-", ":", "=", ">") or previous in ("+", "-"):
            continue
        before = code[:column].rstrip()
        if not before or not (before[-1].isalnum() or before[-1] in "_)]}'"):
            continue
        if re.search(r"\b(return|assign|begin|else|case|if)$", before):
            continue
        sign = match.group(0)
        sites.append((column, sign, "-" if sign == "+" else "+"))
    return sites


def site_negation(code):
    sites = []
    for column, text in find_all(r"!(?!=)", code):
        sites.append((column, "!", ""))
    for column, text in find_all(r"~(?![&|^])", code):
        sites.append((column, "~", ""))
    return sites


def site_constant(code):
    sites = []
    for match in re.finditer(r"(?<![\w'])(1'b)([01])(?![\w])", code):
        value = match.group(2)
        sites.append((match.start(2), value, "1" if value == "0" else "0"))
    for match in re.finditer(r"(?<![\w'])'([01])(?![\w])", code):
        value = match.group(1)
        sites.append((match.start(1), value, "1" if value == "0" else "0"))
    return sites


def site_increment(code):
    sites = []
    for match in re.finditer(r"(?<![+\-])[+\-]\s*(?:\d+'[bdhBDH])?(1)(?![\w'])", code):
        sites.append((match.start(1), "1", "0"))
    return sites


def site_index(code):
    sites = []
    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", code):
        value = int(match.group(1))
        new = str(value - 1) if value > 0 else str(value + 1)
        sites.append((match.start(1), match.group(1), new))
    return sites


def site_ternary(code):
    """Swap the two branches of a ?: whose branches both end on this line."""
    sites = []
    pairs = {"(": ")", "[": "]", "{": "}"}
    for question in [index for index, char in enumerate(code) if char == "?"]:
        level = 0
        nested = 0
        colon = None
        index = question + 1
        while index < len(code):
            char = code[index]
            if char in pairs:
                level += 1
            elif char in ")]}":
                if level == 0:
                    break
                level -= 1
            elif level == 0 and char == "?":
                nested += 1
            elif level == 0 and char == ":":
                if nested == 0:
                    colon = index
                    break
                nested -= 1
            elif level == 0 and char in ";,":
                break
            index += 1
        if colon is None:
            continue
        level = 0
        end = None
        index = colon + 1
        while index < len(code):
            char = code[index]
            if char in pairs:
                level += 1
            elif char in ")]}":
                if level == 0:
                    end = index
                    break
                level -= 1
            elif level == 0 and char in ";,":
                end = index
                break
            index += 1
        if end is None:
            continue
        true_text = code[question + 1:colon]
        false_text = code[colon + 1:end]
        if not true_text.strip() or not false_text.strip():
            continue
        if true_text.strip() == false_text.strip():
            continue
        old = code[question:end]
        new = "? " + false_text.strip() + " : " + true_text.strip()
        if old.endswith(" ") or false_text.endswith(" "):
            new += " "
        sites.append((question, old, new))
    return sites


OPERATORS = [
    ("eq", site_equality),
    ("rel", site_relation),
    ("logic", site_logical),
    ("bit", site_bitwise),
    ("arith", site_arithmetic),
    ("not", site_negation),
    ("const", site_constant),
    ("incr", site_increment),
    ("index", site_index),
    ("ternary", site_ternary),
]


def mutations(text, code):
    result = []
    seen = set()
    for name, finder in OPERATORS:
        for column, old, new in finder(code):
            if text[column:column + len(old)] != old:
                continue
            new_text = text[:column] + new + text[column + len(old):]
            if new_text != text and new_text not in seen:
                seen.add(new_text)
                result.append((name, column, new_text))
    return result


def identifiers(code):
    return re.findall(r"[A-Za-z_]\w*", code)


def is_control_name(name):
    base = re.sub(r"_(q|d|n|next|r)$", "", name)
    return any(
        part in CONTROL_WORDS or part.endswith(("valid", "ready"))
        for part in base.lower().split("_")
    )


def classify(code, target):
    if re.search(r"\b(if|case|casez|while|for)\s*\(", code):
        return "control"
    if re.search(r"&&|\|\||==|!=|(?<![<>=!])[<>](?![<>])|!(?!=)", code):
        scrubbed = code
        for column in sorted(assignment_columns(code), reverse=True):
            scrubbed = scrubbed[:column] + "  " + scrubbed[column + 2:]
        if re.search(r"&&|\|\||==|!=|(?<![<>=!\-|])[<>]=?(?![<>])|!(?!=)", scrubbed):
            return "control"
    port = re.match(r"\s*\.(\w+)\s*\(", code)
    if port:
        return "control" if is_control_name(port.group(1)) else "data"
    if target and "." not in target and is_control_name(target):
        return "control"
    if target and re.search(r"=\s*" + re.escape(target) + r"\s*[+\-]", code):
        return "control"
    return "data"


def statement_target(code):
    match = re.match(
        r"\s*(?:assign\s+)?(?:\w+\s*:\s*)?(?:if\s*\(.*\)\s*|else\s+)*"
        r"([A-Za-z_][\w]*(?:\[[^\]]*\])*(?:\.\w+)*)\s*(?:<=|=)(?!=)",
        code,
    )
    if not match:
        return None
    return re.sub(r"\[[^\]]*\]", "", match.group(1))


def candidates(root, unit):
    result = []
    for path in sorted((root / "rtl" / unit).glob("*.sv")):
        relative = path.relative_to(root).as_posix()
        lines = path.read_text().split("\n")
        counts = {}
        for line in lines:
            counts[line] = counts.get(line, 0) + 1
        target = None
        open_statement = False
        block_depth = 0
        reset_depth = None
        for number, text, code, region in Scanner(lines).walk():
            stripped = code.strip()

            # Reset branch of a clocked block
            in_reset = reset_depth is not None
            if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code) and re.search(r"\bbegin\b", code):
                reset_depth = block_depth
            for keyword in re.findall(r"\b(begin|end)\b", code):
                if keyword == "end":
                    block_depth -= 1
                    if reset_depth is not None and block_depth <= reset_depth:
                        reset_depth = None
                else:
                    block_depth += 1
            if region != "logic":
                open_statement = False
                continue
            new_target = statement_target(code)
            if new_target:
                target = new_target
            elif not open_statement:
                target = None
            open_statement = not stripped.endswith((";", "begin", "end")) and not re.match(
                r"(end|endcase|begin)\b", stripped
            )
            if counts[text] != 1 or "\t" in text:
                continue
            if re.search(r"\brst_n\b", code) and re.search(r"\bif\b", code):
                continue
            sites = mutations(text, code)
            if not sites:
                continue
            kind = classify(code, target)
            if in_reset and kind == "data":
                continue
            result.append(
                {
                    "unit": unit,
                    "file": relative,
                    "line": number,
                    "old": text,
                    "class": kind,
                    "sites": sites,
                    "words": set(identifiers(code)) | set(path.stem.split("_")),
                }
            )
    return result


def shuffle(items, seed, count):
    """shuf over the items with a fixed random source made of the seed."""
    if not items:
        return []
    command = 'shuf -n "$1" --random-source=<(yes -- "$2")'
    run = subprocess.run(
        ["bash", "-c", command, "shuf", str(count), seed],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return run.stdout.splitlines()


def read_tests(path):
    tests = []
    if not path.is_file():
        return tests
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        tests.append((fields[0], fields[1] if len(fields) > 1 else "1"))
    return tests


def known_failures(root):
    known = set()
    path = root / KNOWN_FAILURES
    if path.is_file():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and not fields[0].startswith("#"):
                known.add((fields[0], fields[1]))
    return known


def own_testbench(root, relative):
    """The unit testbench whose file list names this RTL file itself."""
    for files in sorted((root / "dv" / "unit").glob("*/files.f")):
        if relative in files.read_text().split():
            return files.parent.name
    return None


def pick_test(root, unit, words, testbench=None):
    testbench = testbench or unit
    unit_dir = root / "dv" / "unit" / testbench
    tests = []
    known = known_failures(root)
    if (unit_dir / "files.f").is_file():
        tests = [
            test for test in read_tests(unit_dir / "tests.txt") if (testbench, test[0]) not in known
        ]
    if not tests:
        testbench = "top"
        tests = [
            test for test in read_tests(root / "dv" / "top" / "tests.txt")
            if ("top", test[0]) not in known
        ]
    if not tests:
        return testbench, "-", "-"
    lowered = {word.lower() for word in words}
    best = max(
        enumerate(tests),
        key=lambda item: (len(set(item[1][0].split("_")) & lowered), -item[0]),
    )[1]
    return testbench, best[0], best[1]


def read_table(path):
    rows = []
    if path.is_file():
        for line in path.read_text().split("\n"):
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def read_left(path):
    """Rows that left the table stay in it as comments, '# left, REASON: ROW'."""
    rows = []
    if path.is_file():
        for line in path.read_text().split("\n"):
            if line.startswith(LEFT_MARK) and ": " in line:
                rows.append(dict(zip(COLUMNS, line.split(": ", 1)[1].split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30, help="rows in the table after the draw")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", nargs="*", default=UNITS)
    parser.add_argument("--root", default=".")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--files", nargs="*", help="draw only from these RTL files, each tested "
                        "by the unit testbench that lists it, if there is one")
    args = parser.parse_args()

    root = Path(args.root)
    table = Path(args.table)
    existing = read_table(table)
    left = read_left(table)
    taken = {(row["file"], row["old"]) for row in existing + left}

    pool = []
    for unit in args.units:
        if not (root / "rtl" / unit).is_dir():
            sys.exit(f"draw: rtl/{unit} does not exist")
        pool += [c for c in candidates(root, unit) if (c["file"], c["old"]) not in taken]
    if args.files is not None:
        missing = [name for name in args.files if not (root / name).is_file()]
        if missing:
            sys.exit(f"draw: {' '.join(missing)} not found")
        pool = [c for c in pool if c["file"] in args.files]

    if args.list:
        for candidate in pool:
            print(f"{candidate['class']}\t{candidate['file']}:{candidate['line']}\t"
                  f"{len(candidate['sites'])}\t{candidate['old'].strip()}")
        print(f"{len(pool)} candidate lines, "
              f"{sum(c['class'] == 'control' for c in pool)} control", file=sys.stderr)
        return

    # Top the table up to the count, half control and half data, each class
    # drawn across every unit
    standing = {kind: sum(row["class"] == kind for row in existing) for kind in ("control", "data")}
    needed = args.count - len(existing)
    if needed <= 0:
        print(f"draw: {table} already holds {len(existing)} rows")
        return
    control_count = min(max((args.count + 1) // 2 - standing["control"], 0), needed)
    wanted = {"control": control_count, "data": needed - control_count}
    drawn = []
    for kind in ("control", "data"):
        keys = [f"{c['file']}:{c['line']}" for c in pool if c["class"] == kind]
        if not wanted[kind]:
            continue
        if len(keys) < wanted[kind]:
            sys.exit(f"draw: only {len(keys)} {kind} lines for {wanted[kind]} mutants")
        picked = set(shuffle(keys, f"{args.seed}-{kind}", wanted[kind]))
        drawn += [c for c in pool if f"{c['file']}:{c['line']}" in picked]

    numbers = [int(row["id"][1:]) for row in existing + left if row["id"][1:].isdigit()]
    next_number = max(numbers, default=0) + 1
    rows = []
    for candidate in sorted(drawn, key=lambda c: (c["file"], c["line"])):
        identifier = f"M{next_number:02d}"
        next_number += 1
        keys = [f"{index}" for index in range(len(candidate["sites"]))]
        choice = int(shuffle(keys, f"{args.seed}-{identifier}", 1)[0])
        operator, column, new_text = candidate["sites"][choice]
        own = own_testbench(root, candidate["file"]) if args.files is not None else None
        testbench, test, seed = pick_test(root, candidate["unit"], candidate["words"], own)
        rows.append(
            [
                identifier,
                candidate["unit"],
                candidate["file"],
                str(candidate["line"]),
                candidate["old"],
                new_text,
                operator,
                candidate["class"],
                testbench,
                test,
                seed,
                "new",
            ]
        )

    # Later draws only add rows
    table.parent.mkdir(parents=True, exist_ok=True)
    if not table.is_file() or not table.read_text().strip():
        table.write_text("\t".join(COLUMNS) + "\n")
    with table.open("a") as handle:
        over = " ".join(args.files) if args.files is not None else " ".join(args.units)
        handle.write(f"# seed {args.seed}, {len(rows)} rows over {over}\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw: {len(rows)} rows added to {table}")


if __name__ == "__main__":
    main()
