#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

GOAL = 90.0
SOURCES = "rtl/"
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_points(path):
    """Sum every point over its instances, keyed by its place in the source."""
    points = defaultdict(int)
    spans = {}
    for line in Path(path).read_text(errors="replace").splitlines():
        match = POINT.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            key, _, value = item.partition("\x02")
            fields[key] = value
        page = fields.get("page", "").split("/", 1)[0]
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), page,
               fields.get("o", ""))
        points[key] += int(match.group(2))
        spans[key] = fields.get("S", "")
    return points, spans


def span_lines(span, line):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def read_exclusions(path):
    entries = []
    problems = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if len(words) < 3 or not re.fullmatch(r"\*|\d+(-\d+)?", words[1]):
            problems.append(f"{path}:{number}: expected FILE LINE[-LINE] REASON")
            continue
        first, _, last = words[1].replace("*", "1-1000000").partition("-")
        entries.append({"file": words[0], "first": int(first), "last": int(last or first),
                        "reason": words[2], "where": f"{path}:{number}", "used": 0})
    return entries, problems


def excluded(entries, name, line):
    for entry in entries:
        if fnmatch.fnmatch(name, entry["file"]) and entry["first"] <= line <= entry["last"]:
            entry["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL.")
    parser.add_argument("data")
    parser.add_argument("exclusions")
    parser.add_argument("--out")
    options = parser.parse_args()

    points, spans = read_points(options.data)
    entries, problems = read_exclusions(options.exclusions)

    # LINES AND BRANCHES
    line_hits = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    uncovered_branches = []
    excluded_count = defaultdict(int)
    for key, count in sorted(points.items()):
        name, line, _, page, comment = key
        if not name.startswith(SOURCES):
            continue
        if page == "v_line":
            for number in span_lines(spans[key], line):
                if excluded(entries, name, number):
                    excluded_count["line"] += 1
                    continue
                # A line counts as run only when every block that holds it has run.
                previous = line_hits[name].get(number, True)
                line_hits[name][number] = previous and count > 0
        elif page == "v_branch":
            if excluded(entries, name, line):
                excluded_count["branch"] += 1
                continue
            branches[name][1] += 1
            if count:
                branches[name][0] += 1
            else:
                uncovered_branches.append(f"{name}:{line} {comment}")

    # USER COVER POINTS
    cover = defaultdict(int)
    for key, count in points.items():
        if key[3] == "v_user":
            cover[f"{key[0]}:{key[1]}"] += count

    rows = []
    totals = [0, 0, 0, 0]
    for name in sorted(set(line_hits) | set(branches)):
        lines = line_hits[name]
        line_hit = sum(lines.values())
        branch_hit, branch_total = branches[name]
        rows.append(f"{name:44} {line_hit:6}/{len(lines):<6} {percent(line_hit, len(lines)):6.1f}%"
                    f" {branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}%")
        totals[0] += line_hit
        totals[1] += len(lines)
        totals[2] += branch_hit
        totals[3] += branch_total
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])

    out = [f"{'file':44} {'lines':>13} {'':7} {'branches':>13}"]
    out += rows
    out.append(f"{'total':44} {totals[0]:6}/{totals[1]:<6} {line_total:6.1f}%"
               f" {totals[2]:6}/{totals[3]:<6} {branch_total:6.1f}%")
    out.append(f"excluded: {excluded_count['line']} line points, {excluded_count['branch']} branches")
    out.append("")
    out.append("cover properties of the checkers:")
    for place, count in sorted(cover.items()):
        out.append(f"  {place:50} {count}")
    out.append("")
    out.append("branches never taken:")
    out += ["  " + text for text in uncovered_branches]

    for entry in entries:
        if not entry["used"]:
            problems.append(f"{entry['where']}: exclusion matches no coverage point")
    status = 0
    for name, value in (("line", line_total), ("branch", branch_total)):
        if value < GOAL:
            problems.append(f"{name} coverage {value:.1f}% is below {GOAL:.0f}%")
    for place, count in sorted(cover.items()):
        if not count:
            problems.append(f"cover property {place} never reached")
    out += [f"FAIL {text}" for text in problems]
    if problems:
        status = 1
    else:
        out.append(f"PASS coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%")

    text = "\n".join(out) + "\n"
    if options.out:
        Path(options.out).write_text(text)
    head = out.index("")
    print("\n".join(out[:head]))
    print("\n".join(line for line in out if line.startswith(("FAIL", "PASS"))))
    return status


if __name__ == "__main__":
    sys.exit(main())
