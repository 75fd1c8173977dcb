#!/usr/bin/env python3
import argparse
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
READY = Path("dv/mutants/units_ready.list")
TESTS = Path("dv/tests.list")
SOURCES = Path("rtl/core")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]

SKIPPED_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b|genvar\b|"
    r"for\b|function\b|endfunction\b|task\b|endtask\b|generate\b|endgenerate\b|\)|\);)"
)
CONTROL_NAME = re.compile(
    r"(state|valid|ready|busy|enable|_en\b|start|done|first|last|lock|swap|pending|"
    r"req|grant|ack|sel|phase|full|empty|veto|l1a|flag|wait|hold|arm|decided|strobe|fire)",
    re.IGNORECASE,
)


def code_spans(code):
    """Yields (start, end) of the parts of code outside brackets."""
    depth = 0
    start = 0
    for index, char in enumerate(code):
        if char == "[":
            if depth == 0 and index > start:
                yield start, index
            depth += 1
        elif char == "]":
            depth -= 1
            if depth == 0:
                start = index + 1
    if depth == 0 and start < len(code):
        yield start, len(code)


def replace_operator(code, pattern, replacement):
    for start, end in code_spans(code):
        match = re.compile(pattern).search(code, start, end)
        if match:
            return code[: match.start()] + replacement + code[match.end() :]
    return None


def invert_condition(code):
    match = re.search(r"\bif \((.*)\)( begin)?\s*$", code)
    if not match:
        return None
    return code[: match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1) :]


def constant_off_by_one(code):
    # Replication counts are left alone: changing one changes a width, not a value.
    counts = [match.span(1) for match in re.finditer(r"\{([^{},]*)\{", code)]
    for start, end in code_spans(code):
        pattern = re.compile(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b|(?<!['\w])(\d+)\b(?!')")
        for match in pattern.finditer(code, start, end):
            if any(low <= match.start() < high for low, high in counts):
                continue
            if match.group(4) is not None:
                value = int(match.group(4))
                return code[: match.start()] + str(value + 1) + code[match.end() :]
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
            value = int(match.group(3).replace("_", ""), base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
            text = f"{width}'{match.group(2)}{digits}"
            return code[: match.start()] + text + code[match.end() :]
    return None


def bit_index(code):
    match = re.search(r"(\w)\[(\d+)\]", code)
    if not match:
        return None
    value = int(match.group(2))
    value = value - 1 if value > 0 else value + 1
    return code[: match.start(2)] + str(value) + code[match.end(2) :]


OPERATORS = [
    ("eq_to_ne", lambda code: replace_operator(code, r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", lambda code: replace_operator(code, r"!=(?!=)", "==")),
    ("and_to_or", lambda code: replace_operator(code, r"&&", "||")),
    ("or_to_and", lambda code: replace_operator(code, r"\|\|", "&&")),
    ("bitand_to_bitor", lambda code: replace_operator(code, r"(?<=[\w)\]] )&(?= [\w(~!{])", "|")),
    ("bitor_to_bitand", lambda code: replace_operator(code, r"(?<=[\w)\]] )\|(?= [\w(~!{])", "&")),
    ("plus_to_minus", lambda code: replace_operator(code, r"(?<=\S) \+ (?=\S)", " - ")),
    ("minus_to_plus", lambda code: replace_operator(code, r"(?<=\S) - (?=\S)", " + ")),
    ("lt_to_le", lambda code: replace_operator(code, r"(?<=\S) < (?=\S)", " <= ")),
    ("gt_to_ge", lambda code: replace_operator(code, r"(?<=\S) > (?=\S)", " >= ")),
    ("invert_condition", invert_condition),
    ("constant_off_by_one", constant_off_by_one),
    ("bit_index", bit_index),
]


def mutations(text):
    code, _, comment = text.partition("//")
    code = code.rstrip()
    found = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            found.append((name, new.strip()))
    return found


def classify(text, operator):
    if operator == "invert_condition" or re.search(r"\b(if|case)\b|\?", text):
        return "control"
    if re.match(r"\s*[\w']+(\s*,\s*[\w']+)*\s*:", text):
        return "control"
    target = re.match(
        r"\s*(?:(?:assign|wire|reg|logic|localparam|integer|signed)\s+|\[[^\]]*\]\s*)*(\w+)", text
    )
    if target and CONTROL_NAME.search(target.group(1)):
        return "control"
    return "datapath"


def read_rows():
    rows = []
    if TABLE.exists():
        lines = TABLE.read_text().splitlines()
        if lines and lines[0].split("\t") != COLUMNS:
            sys.exit(f"{TABLE}: unexpected header")
        rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]
    return rows


def known_units():
    units = set()
    unit_dir = Path("dv/unit")
    if unit_dir.exists():
        units.update(path.name for path in unit_dir.iterdir() if path.is_dir())
    if READY.exists():
        for line in READY.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                units.add(line)
    return units


def unit_of(path, units):
    stem = path.stem.removeprefix("gctp_")
    matches = [unit for unit in units if stem == unit or stem.startswith(unit + "_")]
    return max(matches, key=len) if matches else stem


def unit_tests():
    tests = {}
    if TESTS.exists():
        for line in TESTS.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) >= 3 and words[2].startswith("dv/unit/"):
                tests.setdefault(Path(words[2]).name, words[0])
    return tests


def main():
    parser = argparse.ArgumentParser(description="Add drawn mutants to the table.")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--files", default=".", help="regular expression on the source paths")
    options = parser.parse_args()

    rows = read_rows()
    taken = {(row["file"], int(row["line"])) for row in rows}
    numbers = [int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()]
    next_number = max(numbers, default=0) + 1

    files = [path for path in sorted(SOURCES.rglob("*.v")) if re.search(options.files, str(path))]
    candidates = []
    texts = {}
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if text.strip() and not SKIPPED_LINE.match(text):
                candidates.append(f"{path}:{number}")
                texts[(str(path), number)] = text
    if not candidates:
        sys.exit(f"no candidate lines under {SOURCES}")

    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        source.write_bytes(random.Random(options.seed).randbytes(1 << 22))
        listing = Path(folder) / "lines"
        listing.write_text("\n".join(candidates) + "\n")
        order = subprocess.run(
            ["shuf", f"--random-source={source}", str(listing)],
            check=True,
            capture_output=True,
            text=True,
        ).stdout.split()

    units = known_units()
    tests = unit_tests()
    quota = {"control": (options.count + 1) // 2, "datapath": options.count // 2}
    added = []
    for entry in order:
        file, number = entry.rsplit(":", 1)
        number = int(number)
        if (file, number) in taken:
            continue
        text = texts[(file, number)]
        found = mutations(text)
        if not found:
            continue
        chooser = random.Random(f"{options.seed}:{entry}")
        operator, new = chooser.choice(found)
        kind = classify(text, operator)
        if quota[kind] == 0:
            continue
        quota[kind] -= 1
        unit = unit_of(Path(file), units)
        added.append(
            {
                "id": f"m{next_number:03d}",
                "unit": unit,
                "file": file,
                "line": str(number),
                "old": text.strip(),
                "new": new,
                "kind": kind,
                "test": tests.get(unit, "-"),
            }
        )
        next_number += 1
        if not any(quota.values()):
            break

    need_header = not TABLE.exists() or TABLE.stat().st_size == 0
    with open(TABLE, "a") as table:
        if need_header:
            table.write("\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']} {row['kind']} {row['file']}:{row['line']}: {row['old']} -> {row['new']}")
    print(f"{len(added)} rows added to {TABLE}")
    return 0 if len(added) == options.count else 1


if __name__ == "__main__":
    sys.exit(main())
