#!/usr/bin/env python3
"""Print the sign-off figures of one laid-out build and fail on a missed rule or a missing report."""
import argparse
import json
import re
import sys
from pathlib import Path


# Bits of the frequency meter's Gray-coded reference count, each a path under the maximum delay
GRAY_BITS = 32

# The stated clocks, and no others
CLOCK_PERIODS_PS = {"clk": 2495.0, "ref_clk": 10000.0}

# Timing exceptions with a reason in the constraints: the Gray count's maximum delay and its hold
# false path, the reset levels and the asynchronous inputs
LISTED_EXCEPTIONS = 4

COUNTS = ("cells", "macros", "unrouted_nets", "timing_exceptions_listed",
          "timing_exceptions_other", "ports_without_input_delay", "ports_without_output_delay",
          "untimed_inputs_deliberate", "untimed_inputs_other", "untimed_outputs_other",
          "unused_inputs", "constant_outputs", "untimed_setup_deliberate", "untimed_setup_other",
          "untimed_hold_deliberate", "untimed_hold_other")


class ReportError(Exception):
    pass


def read_signoff(path):
    figures = {}
    corners = {}
    clocks = {}
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    for line in path.read_text().splitlines():
        words = line.split()
        try:
            if len(words) == 2 and words[0] in COUNTS and words[0] not in figures:
                figures[words[0]] = int(words[1])
            elif len(words) == 2 and words[0] == "area_um2":
                figures[words[0]] = float(words[1])
            elif len(words) == 3 and words[0] in ("setup_slack_ps", "hold_slack_ps",
                                                  "gray_setup_slack_ps"):
                corners.setdefault(words[1], {})[words[0]] = float(words[2])
            elif len(words) == 3 and words[0] == "gray_paths":
                corners.setdefault(words[1], {})[words[0]] = int(words[2])
            elif len(words) == 3 and words[0] == "clock_period_ps" and words[1] not in clocks:
                clocks[words[1]] = float(words[2])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"cannot read line '{line}' of {path}") from None
    for name in ("area_um2",) + COUNTS:
        if name not in figures:
            raise ReportError(f"no {name} in {path}")
    for corner in ("WC", "BC"):
        for name in ("setup_slack_ps", "hold_slack_ps", "gray_paths"):
            if name not in corners.get(corner, {}):
                raise ReportError(f"no {name} for corner {corner} in {path}")
    return figures, corners, clocks


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return int(metrics[key])


def read_result(path, pattern):
    """The one line that a check step leaves, matched whole."""
    if not path.is_file():
        raise ReportError(f"missing result {path}")
    match = re.fullmatch(pattern, path.read_text().strip())
    if not match:
        raise ReportError(f"cannot read {path}")
    return match.group(1)


def read_proofs(path, build, units):
    """Exit status of each proof of the equivalence step: each unit of the synthesized netlist
    against the RTL, and the routed netlist against the synthesized one."""
    if not path.is_file():
        raise ReportError(f"missing result {path}")
    proofs = {}
    for text in path.read_text().splitlines():
        match = re.fullmatch(rf"equivalence {build} (unit:\w+|routed) exit (\d+)", text.strip())
        if not match:
            raise ReportError(f"cannot read line '{text}' of {path}")
        proofs[match.group(1)] = int(match.group(2))
    expected = [f"unit:{unit}" for unit in units] + ["routed"]
    for proof in expected:
        if proof not in proofs:
            raise ReportError(f"no {proof} proof in {path}")
    extra = set(proofs) - set(expected)
    if extra:
        raise ReportError(f"unexpected proofs {' '.join(sorted(extra))} in {path}")
    return proofs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--work", required=True, type=Path, help="folder of synthesis and eq")
    parser.add_argument("--reports", required=True, type=Path, help="the flow's reports")
    parser.add_argument("--logs", type=Path, help="the flow's logs (default beside reports)")
    parser.add_argument("--units", required=True, nargs="+", help="the units proved apart")
    args = parser.parse_args()
    logs = args.logs or Path(str(args.reports).replace("/reports/", "/logs/"))

    failed = False

    def line(check, value, passed=None):
        nonlocal failed
        verdict = "" if passed is None else ("PASS " if passed else "FAIL ")
        failed |= passed is False
        print(f"{verdict}pnr {args.build} {check} {value}")

    def read(check, reader, *reader_args):
        try:
            return reader(*reader_args)
        except (ReportError, ValueError, OSError) as error:
            line(check, error, False)
            return None

    # LAYOUT
    signoff = read("signoff", read_signoff, args.reports / "gctp_signoff.rpt")
    if signoff is not None:
        figures, corners, clocks = signoff
        line("cells", figures["cells"])
        line("area_um2", f"{figures['area_um2']:.1f}")
        line("macros", figures["macros"])
        for corner in ("WC", "BC"):
            for name in ("setup_slack_ps", "hold_slack_ps"):
                slack = corners[corner][name]
                line(f"{corner} {name}", f"{slack:.1f}", slack >= 0.0)
            paths = corners[corner]["gray_paths"]
            line(f"{corner} gray_paths", paths, paths == GRAY_BITS)
            if "gray_setup_slack_ps" in corners[corner]:
                slack = corners[corner]["gray_setup_slack_ps"]
                line(f"{corner} gray_setup_slack_ps", f"{slack:.1f}", slack >= 0.0)
        line("unrouted_nets", figures["unrouted_nets"], figures["unrouted_nets"] == 0)

        # CONSTRAINTS
        for clock in sorted(CLOCK_PERIODS_PS.keys() | clocks.keys()):
            if clock not in clocks:
                line(f"{clock} clock_period_ps", "missing", False)
            else:
                period = clocks[clock]
                line(f"{clock} clock_period_ps", f"{period:.1f}",
                     period == CLOCK_PERIODS_PS.get(clock))
        listed = figures["timing_exceptions_listed"]
        line("timing_exceptions_listed", f"{listed} of {LISTED_EXCEPTIONS}",
             listed == LISTED_EXCEPTIONS)
        for name in ("timing_exceptions_other", "ports_without_input_delay",
                     "ports_without_output_delay", "untimed_inputs_other", "untimed_outputs_other",
                     "untimed_setup_other", "untimed_hold_other"):
            line(name, figures[name], figures[name] == 0)
        for name in ("untimed_inputs_deliberate", "unused_inputs", "constant_outputs",
                     "untimed_setup_deliberate", "untimed_hold_deliberate"):
            line(name, figures[name])
    drc = read("drc_violations", read_drc, logs / "5_2_route.json")
    if drc is not None:
        line("drc_violations", drc, drc == 0)

    # NETLIST CHECKS
    proofs = read("equivalence", read_proofs, args.work / "eq.txt", args.build, args.units)
    if proofs is not None:
        for proof, status in proofs.items():
            line(f"equivalence {proof}", "proved" if status == 0 else f"not proved (exit {status})",
                 status == 0)
        # The RTL to the routed netlist holds only if every link of the chain does.
        chain = all(status == 0 for status in proofs.values())
        line("equivalence rtl_to_routed", "proved" if chain else "not proved", chain)
    xstart = read("xstart_controls", read_result, args.work / "xstart.txt",
                  rf"xstart {args.build} (known|failed)")
    if xstart is not None:
        line("xstart_controls", xstart, xstart == "known")
    gate_test = read("gate_test", read_result, args.work / "gate_test.txt",
                     rf"gate_test {args.build} (\S+ (?:passed|failed))")
    if gate_test is not None:
        line("gate_test", gate_test, gate_test.endswith(" passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
