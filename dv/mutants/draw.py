#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and pick a fault for each."""

import argparse
import csv
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

SKIP_LINE = re.compile(
    r"^\s*(`|module\b|endmodule\b|input\b|output\b|inout\b|wire\b|reg\b|integer\b|genvar\b"
    r"|localparam\b|parameter\b|function\b|endfunction\b|task\b|endtask\b|generate\b"
    r"|endgenerate\b|begin\b|end\b|else\s*$|endcase\b|default\s*:\s*;|\)|\.\w+\s*\()"
)
RESET_START = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)")
CONTROL_NAME = re.compile(
    r"(state|valid|vld|ptr|pointer|count|cnt|busy|full|empty|first|last|soc|pend|take"
    r"|sel|seq|slot|idx|index|level|flag|err|stall|ready|done|start|head|tail|owner"
    r"|turn|credit|phase|active|beat|left|used|open|hit|cut|accept|complete|final|wait"
    r"|lock|grant|issue|_go\b|_en\b|_en_|_wr\b|_rd\b)",
    re.IGNORECASE,
)
LITERAL = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
FILL_ZERO_ONE = re.compile(r"\{([^{}]+)\{1'b([01])\}\}")


def strip_comment(text):
    return text.split("//", 1)[0]


def lhs_name(code):
    match = re.match(r"\s*(?:assign\s+)?([A-Za-z_][\w\[\]:+\-* ]*?)\s*(<=|=)(?!=)", code)
    if match:
        return match.group(1)
    return None


def flip_literal(match):
    width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    if base == "b":
        text = format(value, "b").zfill(len(digits))
    elif base == "h":
        text = format(value, "x")
    else:
        text = str(value)
    return f"{width}'{base}{text}"


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for position in range(start, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                inner = code[start:position]
                return code[:start] + "!(" + inner + ")" + code[position:]
    return None


def flip_reset_value(code):
    match = re.search(r"<=\s*(.+?);", code)
    if not match:
        return None
    value = match.group(1).strip()
    if FILL_ZERO_ONE.fullmatch(value):
        new_value = FILL_ZERO_ONE.sub(
            lambda m: "{" + m.group(1) + "{1'b" + ("1" if m.group(2) == "0" else "0") + "}}", value
        )
    elif LITERAL.fullmatch(value):
        new_value = LITERAL.sub(flip_literal, value)
    else:
        new_value = "~(" + value + ")"
    return code[: match.start(1)] + new_value + code[match.start(1) + len(match.group(1)) :]


def replace_first(pattern, replacement):
    def apply(code):
        new_code, count = re.subn(pattern, replacement, code, count=1)
        return new_code if count else None

    return apply


# The fixed list of faults, in the order used to pick one for a line
OPERATORS = [
    ("eq_to_ne", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", replace_first(r"!=(?!=)", "==")),
    ("and_to_or", replace_first(r"&&", "||")),
    ("or_to_and", replace_first(r"\|\|", "&&")),
    ("bitand_to_or", replace_first(r"(?<=\S) & (?=\S)", " | ")),
    ("bitor_to_and", replace_first(r"(?<=\S) \| (?=\S)", " & ")),
    ("xor_to_or", replace_first(r"(?<=\S) \^ (?=\S)", " | ")),
    ("inc_to_dec", replace_first(r"\+ ((?:\d+'[bdh])?1)\b", r"- \1")),
    ("dec_to_inc", replace_first(r"- ((?:\d+'[bdh])?1)\b", r"+ \1")),
    ("const_bit_flip", lambda code: LITERAL.sub(flip_literal, code, count=1) if LITERAL.search(code) else None),
    ("cond_invert", invert_condition),
]


def candidates(root, under="rtl"):
    """Yield (file, line number, text, kind, operators) for every line a fault fits."""
    for path in sorted((root / under).rglob("*.v")):
        in_block_comment = False
        in_reset = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = strip_comment(text)
            if in_block_comment:
                if "*/" in code:
                    in_block_comment = False
                continue
            if "/*" in code:
                in_block_comment = "*/" not in code
                continue
            if RESET_START.search(code):
                in_reset = True
                continue
            if re.search(r"\belse\b", code):
                in_reset = False
            if not code.strip() or SKIP_LINE.match(code) or "for (" in code:
                continue

            operators = []
            if in_reset and "<=" in code:
                new_code = flip_reset_value(code)
                if new_code:
                    operators.append(("reset_flip", new_code))
            else:
                for name, apply in OPERATORS:
                    new_code = apply(code)
                    if new_code and new_code != code:
                        operators.append((name, new_code))
            if not operators:
                continue

            name = lhs_name(code)
            is_condition = re.match(r"\s*(end\s+)?(else\s+)?(if|case)\b", code)
            boolean = re.search(r"&&|\|\||==|!=", code)
            counter = name and re.search(rf"=\s*{re.escape(name.strip())}\s*[+-]", code)
            control = in_reset or is_condition or boolean or counter or (name and CONTROL_NAME.search(name))
            kind = "control" if control else "datapath"
            relative = path.relative_to(root).as_posix()
            yield relative, number, text, kind, operators


def shuffle(lines, count, seed_file):
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("".join(line + "\n" for line in lines))
        name = handle.name
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={seed_file}", name],
            check=True,
            capture_output=True,
            text=True,
        )
    finally:
        pathlib.Path(name).unlink()
    return result.stdout.splitlines()


def read_tests(path):
    tests = {}
    for text in path.read_text().splitlines():
        text = text.split("#", 1)[0].split()
        if len(text) == 2:
            tests[text[0]] = text[1]
    return tests


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=str(ROOT), help="repository whose rtl/ is drawn from")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--seed-file", default=str(HERE / "shuf.seed"))
    parser.add_argument("--tests", default=str(HERE / "unit_tests.txt"))
    parser.add_argument("--count", type=int, default=30, help="rows to draw, half in control logic")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--under", default="rtl", help="folder of the repository to draw from")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = []
    if table.exists():
        if not args.add:
            sys.exit(f"{table} exists; the table is drawn once, use --add for more rows")
        with table.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    # A line counts as taken by its number when drawn and by its text, since
    # lines move as the RTL changes
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}

    found = {}
    for relative, number, text, kind, operators in candidates(pathlib.Path(args.root).resolve(), args.under):
        if (relative, number) not in taken and (relative, text.strip()) not in taken_text:
            found[f"{relative}:{number}"] = (relative, number, text, kind, operators)

    tests = read_tests(pathlib.Path(args.tests))
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    control_count = args.count // 2
    for kind, count in (("control", control_count), ("datapath", args.count - control_count)):
        pool = sorted(key for key, value in found.items() if value[3] == kind)
        if len(pool) < count:
            sys.exit(f"only {len(pool)} {kind} lines to draw {count} from")
        for key in shuffle(pool, count, args.seed_file):
            relative, number, text, kind, operators = found[key]
            name, new_code = operators[next_id % len(operators)]
            comment = text[len(strip_comment(text)) :]
            unit = pathlib.Path(relative).stem
            rows.append(
                {
                    "id": f"m{next_id:02d}",
                    "unit": unit,
                    "file": relative,
                    "line": str(number),
                    "kind": kind,
                    "operator": name,
                    "old": text.strip(),
                    "new": (new_code + comment).strip(),
                    "test": tests.get(unit, "-"),
                    "waiver": "-",
                }
            )
            next_id += 1

    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{table}: {len(rows)} rows")


if __name__ == "__main__":
    main()
