#!/usr/bin/env python3
import argparse
import fnmatch
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

GOAL = 90.0
SOURCES = "rtl/"
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
MODEL = Path(__file__).resolve().parent.parent / "model"
GOALS_SECTION = "Cover goals"
PLAN_SECTION = "Goals not reached in CI"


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


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def model_goals():
    """The cover goals of every scenario, as the reference model holds them."""
    sys.path.insert(0, str(MODEL))
    import gctp_model
    import gctp_periphery
    goals = {}
    for table in (gctp_model.COVER_GOALS, gctp_periphery.COVER_GOALS):
        for scenario, points in table.items():
            goals.setdefault(scenario, {}).update(points)
    return goals


def plan_waivers(path):
    """Goals that the test plan lists as not reached in CI: the rows of the list table under its
    heading, each a goal (SCENARIO.POINT, CHECKER.LABEL or FILE:LINE of a cover property) and a
    reason."""
    lines = Path(path).read_text().splitlines()
    waivers = {}
    problems = []
    try:
        start = lines.index(PLAN_SECTION) + 2
    except ValueError:
        return waivers, [f"{path}: no section {PLAN_SECTION!r}"]
    row = None
    for number in range(start, len(lines)):
        line = lines[number]
        if number + 1 < len(lines) and re.fullmatch(r"[-=~]{3,}", lines[number + 1]):
            break
        goal = re.match(r"^\s*\* - ``([^`]+)``\s*$", line)
        reason = re.match(r"^\s*- (\S.*)$", line)
        if goal:
            row = goal.group(1)
            waivers[row] = ""
        elif reason and row is not None and not waivers[row]:
            waivers[row] = reason.group(1)
        elif row is not None and waivers[row] and line.strip():
            waivers[row] += " " + line.strip()
    for goal, reason in waivers.items():
        if goal != "goal" and not reason:
            problems.append(f"{path}: cover goal {goal} is listed without a reason")
    waivers.pop("goal", None)
    return waivers, problems


def plan_properties(path):
    """The cover properties that the test plan names, as {CHECKER.LABEL: test}: the rows of the
    table under its cover goals heading, whose cells are a checker, a label, what reaches it and
    the test whose coverage run must reach it."""
    text = Path(path).read_text()
    start = text.find(GOALS_SECTION + "\n")
    if start < 0:
        return {}, [f"{path}: no section {GOALS_SECTION!r}"]
    end = text.find(PLAN_SECTION + "\n", start)
    properties = {}
    problems = []
    for row in re.split(r"^\s*\* - ", text[start:end], flags=re.MULTILINE)[2:]:
        row = row.split("\n\n", 1)[0]
        cells = [" ".join(cell.split()) for cell in re.split(r"^\s*- ", row, flags=re.MULTILINE)]
        names = [re.fullmatch(r"``(\w+)``", cell) for cell in cells]
        if len(cells) != 4 or not (names[0] and names[1] and names[3]):
            problems.append(f"{path}: cover property row {cells[:2]} needs a checker, a label, "
                            "a condition and a test")
        else:
            properties[f"{names[0].group(1)}.{names[1].group(1)}"] = names[3].group(1)
    return properties, problems


def run_cover(folder, test, cache):
    """The user cover points of the runs of one test, summed over its seeds, or None when the
    test has no run."""
    if test not in cache:
        files = sorted(Path(folder).glob(f"{test}.*.dat"))
        cover = defaultdict(int) if files else None
        for path in files:
            for key, count in read_points(path)[0].items():
                if key[3] == "v_user" and key[4]:
                    cover[f"{Path(key[0]).stem}.{key[4]}"] += count
        cache[test] = cover
    return cache[test]


def read_goal_runs(folder):
    """Cover points of the model, summed over the runs of each scenario."""
    reached = {}
    runs = {}
    for path in sorted(Path(folder).glob("*.json")):
        run = json.loads(path.read_text())
        scenario = run["scenario"]
        runs[scenario] = runs.get(scenario, 0) + 1
        counts = reached.setdefault(scenario, {})
        for name, value in run["cover"].items():
            counts[name] = counts.get(name, 0) + value
    return reached, runs


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL.")
    parser.add_argument("data")
    parser.add_argument("exclusions")
    parser.add_argument("--goals", required=True, help="folder of the model's cover points")
    parser.add_argument("--plan", required=True, help="test plan listing goals outside CI")
    parser.add_argument("--runs", required=True, help="folder of the coverage data of each run")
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
        if page not in ("v_line", "v_branch"):
            continue
        # Verilator gives the lines of an if or case arm to its branch point, not to a line point,
        # so both kinds of point hold lines. A line counts as run only when every point that holds
        # it has run.
        for number in span_lines(spans[key], line):
            if excluded(entries, name, number):
                excluded_count["line"] += 1
                continue
            previous = line_hits[name].get(number, True)
            line_hits[name][number] = previous and count > 0
        if page == "v_branch":
            if excluded(entries, name, line):
                excluded_count["branch"] += 1
                continue
            branches[name][1] += 1
            if count:
                branches[name][0] += 1
            else:
                uncovered_branches.append(f"{name}:{line} {comment}")

    # USER COVER POINTS
    # A labelled cover property is named CHECKER.LABEL, an unlabelled one FILE:LINE.
    cover = defaultdict(int)
    for key, count in points.items():
        if key[3] == "v_user":
            name = f"{Path(key[0]).stem}.{key[4]}" if key[4] else f"{key[0]}:{key[1]}"
            cover[name] += count

    rows = []
    low = []
    totals = [0, 0, 0, 0]
    for name in sorted(set(line_hits) | set(branches)):
        lines = line_hits[name]
        line_hit = sum(lines.values())
        branch_hit, branch_total = branches[name]
        if percent(line_hit, len(lines)) < GOAL or percent(branch_hit, branch_total) < GOAL:
            problems.append(f"{name} is below {GOAL:.0f}% of its lines or branches")
            low.append(f"  {name}: lines {ranges(n for n, run in lines.items() if not run)}")
            low += ["    branch " + text.split(":", 1)[1] for text in uncovered_branches
                    if text.startswith(name + ":")]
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
    out.append("files under 90%, with the lines never run and the branches never taken:")
    out += low or ["  none"]

    # COVER GOALS
    waivers, plan_problems = plan_waivers(options.plan)
    problems += plan_problems
    used_waivers = set()
    reached, runs = read_goal_runs(options.goals)
    out.append("")
    out.append("cover goals of the model, summed over the runs of each scenario (reached/needed):")
    for scenario, points in sorted(model_goals().items()):
        counts = reached.get(scenario, {})
        out.append(f"  {scenario} ({runs.get(scenario, 0)} runs)")
        for point, minimum in sorted(points.items()):
            goal = f"{scenario}.{point}"
            count = counts.get(point, 0)
            note = ""
            if count < minimum:
                if goal in waivers or scenario in waivers:
                    used_waivers.add(goal if goal in waivers else scenario)
                    note = "  not reached, listed in the test plan"
                else:
                    problems.append(f"cover goal {goal} reached {count}, needs {minimum}")
                    note = "  NOT REACHED"
            out.append(f"    {point:40} {count:>10}/{minimum}{note}")
    for scenario in sorted(set(reached) - set(model_goals())):
        out.append(f"  {scenario} ({runs[scenario]} runs): no goals in the model")

    out.append("")
    out.append("cover properties of the checkers:")
    for place, count in sorted(cover.items()):
        note = ""
        if not count:
            if place in waivers:
                used_waivers.add(place)
                note = "  not reached, listed in the test plan"
            else:
                problems.append(f"cover property {place} never reached")
                note = "  NOT REACHED"
        out.append(f"  {place:50} {count}{note}")
    named, plan_problems = plan_properties(options.plan)
    problems += plan_problems
    for place in sorted(set(named) - set(cover)):
        problems.append(f"cover property {place} of the test plan is in no build")
        out.append(f"  {place:50} -  NOT BUILT")
    out.append("")
    out.append("cover properties of the test plan in the run that must reach each:")
    cache = {}
    for place, test in sorted(named.items()):
        counts = run_cover(options.runs, test, cache)
        count = None if counts is None else counts.get(place, 0)
        if count is None:
            problems.append(f"cover property {place}: {test} is not among the coverage runs")
        elif not count and place not in waivers:
            problems.append(f"cover property {place} not reached in {test}")
        out.append(f"  {place:50} {test:28} {'-' if count is None else count}")
    for goal in sorted(set(waivers) - used_waivers):
        problems.append(f"{options.plan}: listed cover goal {goal} is reached or unknown")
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
    print("\n".join(out[out.index("files under 90%, with the lines never run and the branches "
                                "never taken:"):][:40]))
    print("\n".join(line for line in out if line.startswith(("FAIL", "PASS"))))
    return status


if __name__ == "__main__":
    sys.exit(main())
