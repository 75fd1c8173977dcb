#!/usr/bin/env python3
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFS = ROOT / "rtl" / "gctp_defs.vh"
HEADER = ROOT / "sw" / "gctp_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

# Shared names that the header must carry with the same value.
SHARED_PREFIXES = ("GCTP_REG_", "GCTP_TAB_", "GCTP_ST_", "GCTP_GRP_")
SHARED_NAMES = ("GCTP_ID_VALUE", "GCTP_STATUS_W", "GCTP_GROUPS", "GCTP_RGENS", "GCTP_PGENS",
                "GCTP_BUCKETS")

# Reset values are named after the field in the RTL and after the register in the header.
RESET_NAMES = {
    "GCTP_RELOCK_RESET": "GCTP_TIM_CTRL_RESET",
    "GCTP_LB_ORBITS_RESET": "GCTP_LB_ORBITS_RESET",
    "GCTP_FREQ_GATE_RESET": "GCTP_FREQ_GATE_RESET",
    "GCTP_BUSY_MON_RESET": "GCTP_BUSY_MON_CTRL_RESET",
}

problems = []


def problem(text):
    problems.append(text)
    print("MISMATCH " + text)


# RTL DEFINITIONS
def verilog_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d*)'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text, 0)


def read_defs():
    values = {}
    pattern = re.compile(r"localparam\s+(?:integer\s+|\[[^\]]+\]\s*)?(\w+)\s*=\s*([^;]+);")
    for match in pattern.finditer(DEFS.read_text()):
        try:
            values[match.group(1)] = verilog_number(match.group(2))
        except ValueError:
            pass
    return values


# C HEADER
class Header:
    def __init__(self, text):
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S).replace("\\\n", " ")
        self.objects = {}
        self.functions = {}
        for line in text.splitlines():
            match = re.match(r"\s*#define\s+(\w+)\(([^)]*)\)\s+(.*)", line)
            if match:
                params = [p.strip() for p in match.group(2).split(",")]
                self.functions[match.group(1)] = (params, match.group(3))
                continue
            match = re.match(r"\s*#define\s+(\w+)\s+(.+)", line)
            if match:
                self.objects[match.group(1)] = match.group(2)

    def evaluate(self, expression, depth=0):
        if depth > 20:
            raise ValueError("macro nesting too deep")
        expression = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b", r"\1", expression)

        def expand(match):
            name = match.group(0)
            if name in self.objects:
                return "(%d)" % self.evaluate(self.objects[name], depth + 1)
            raise ValueError("unknown name " + name)

        expression = re.sub(r"\b[A-Za-z_]\w*\b", expand, expression)
        return int(eval(expression, {"__builtins__": {}}, {}))

    def value(self, name):
        return self.evaluate(self.objects[name])

    def call(self, name, arguments):
        params, body = self.functions[name]
        for param, argument in zip(params, arguments):
            body = re.sub(r"\b%s\b" % param, "(%d)" % argument, body)
        return self.evaluate(body)


# REGISTER MAP OF THE SPECIFICATION
def read_register_map():
    text = SPEC.read_text()
    section = text.split("Register map\n------------", 1)[1].split("\nHost phases\n", 1)[0]
    rows = []
    for block in re.split(r"\n   \* - ", section)[1:]:
        cells = [c.strip() for c in re.split(r"\n     - ", block)]
        if len(cells) < 4 or not cells[1].startswith("``"):
            continue
        cells = [" ".join(c.split()) for c in cells]
        rows.append({
            "address": cells[0],
            "name": cells[1].strip("`"),
            "access": cells[2],
            "fields": cells[3],
        })
    return rows


def parse_address(text):
    """Base and index coefficients of an address such as 0x00410 + 0x40q + 4b or 0x10000 + 4(8t+k)."""
    terms = [t.strip() for t in text.split("+ ", 1)]
    base = int(terms[0], 16)
    coefficients = []
    if len(terms) > 1:
        rest = terms[1].replace(" ", "")
        for term in re.findall(r"(0x[0-9A-Fa-f]+|\d+)?(\([^)]*\)|[a-z])", rest):
            factor = int(term[0], 0) if term[0] else 1
            if term[1].startswith("("):
                for inner in term[1][1:-1].split("+"):
                    match = re.fullmatch(r"(\d*)([a-z])", inner)
                    coefficients.append((match.group(2),
                                         factor * (int(match.group(1)) if match.group(1) else 1)))
            else:
                coefficients.append((term[1], factor))
    return base, coefficients


def field_mask(text):
    text = re.sub(r"\[\d+(?::\d+)?\]\s+at\s+", "", text)
    if re.search(r"\[[^\]]*[A-Za-z][^\]]*\]", text):
        return None
    mask = 0
    found = False
    for high, low in re.findall(r"\[(\d+)(?::(\d+))?\]", text):
        low = low or high
        for bit in range(int(low), int(high) + 1):
            mask |= 1 << bit
        found = True
    return mask if found else None


def main():
    defs = read_defs()
    header = Header(HEADER.read_text())
    checked = 0

    # header against the RTL definitions
    for name, value in sorted(defs.items()):
        if not (name.startswith(SHARED_PREFIXES) or name in SHARED_NAMES or name in RESET_NAMES):
            continue
        header_name = RESET_NAMES.get(name, name)
        if header_name not in header.objects:
            problem("%s of the RTL definitions is missing from the header" % header_name)
            continue
        if header.value(header_name) != value:
            problem("%s is 0x%x in the header and 0x%x in the RTL definitions" %
                    (header_name, header.value(header_name), value))
        checked += 1
    for name in sorted(header.objects):
        if name.startswith(("GCTP_REG_", "GCTP_TAB_")) and not name.endswith("_STRIDE"):
            if name not in defs:
                problem("%s of the header is missing from the RTL definitions" % name)

    # header against the register map
    field_masks = {}
    register_names = [row["name"] for row in read_register_map()]
    for name in header.objects:
        if not name.endswith("_MASK") or name.startswith(("GCTP_REG_", "GCTP_TAB_")):
            continue
        owners = [r for r in register_names if name.startswith("GCTP_%s_" % r)]
        if owners:
            owner = max(owners, key=len)
            field_masks[owner] = field_masks.get(owner, 0) | header.value(name)

    for row in read_register_map():
        name = row["name"]
        prefix = "GCTP_TAB_" if "table" in row["access"] else "GCTP_REG_"
        macro = prefix + name
        base, coefficients = parse_address(row["address"])
        if macro not in header.objects:
            problem("%s (%s) has no offset in the header" % (name, row["address"]))
            continue
        if header.value(macro) != base:
            problem("%s is at 0x%x in the header and %s in the register map" %
                    (name, header.value(macro), row["address"]))
        if coefficients:
            function = macro + "_N"
            if function not in header.functions:
                problem("%s has no index macro %s" % (name, function))
            elif len(header.functions[function][0]) != len(coefficients):
                problem("%s takes %d indices in the header and %d in the register map" %
                        (function, len(header.functions[function][0]), len(coefficients)))
            else:
                for position, (index, stride) in enumerate(coefficients):
                    unit = [1 if k == position else 0 for k in range(len(coefficients))]
                    got = header.call(function, unit) - header.call(function, [0] * len(unit))
                    if got != stride:
                        problem("%s steps 0x%x per %s in the header and 0x%x in the register map" %
                                (function, got, index, stride))
        want = field_mask(row["fields"])
        if want is not None and name != "ID":
            got = field_masks.get(name)
            if got is None:
                problem("%s has no field masks in the header" % name)
            elif got != want:
                problem("%s fields cover 0x%08x in the header and 0x%08x in the register map" %
                        (name, got, want))
        match = re.search(r"reset (0x[0-9A-Fa-f]+|\d+)", row["fields"])
        if match:
            reset_name = "GCTP_%s_RESET" % name
            if reset_name not in header.objects:
                problem("%s has no reset value in the header" % name)
            elif header.value(reset_name) != int(match.group(1), 0):
                problem("%s resets to 0x%x in the header and %s in the register map" %
                        (name, header.value(reset_name), match.group(1)))
        if name == "ID" and header.value("GCTP_ID_VALUE") != int(row["fields"], 16):
            problem("ID reads 0x%x in the header and %s in the register map" %
                    (header.value("GCTP_ID_VALUE"), row["fields"]))
        checked += 1

    if checked < 60:
        problem("only %d names were compared; the sources were not read as expected" % checked)
    print("%d names compared, %d mismatches" % (checked, len(problems)))
    if problems:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
