#!/usr/bin/env python3
# ============================================================================
# check_signoff.py : sign-off checks of one routed layout
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read(path, problems):
    if not path.is_file():
        problems.append(f"missing report {path}")
        return None
    return path.read_text(errors="replace")


def parse_signoff(text, problems):
    figures = {"corners": {}, "latency": {}, "reference": {}}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        try:
            if words[0] in ("signal_nets", "routed_nets", "design_routed") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] == "clock" and len(words) == 3:
                figures["period"] = float(words[2])
            elif words[0] == "corner" and len(words) == 10:
                figures["corners"][words[1]] = {
                    key: float(value) for key, value in zip(words[2::2], words[3::2])}
            elif words[0] == "unit_inputs" and len(words) == 4 and words[2] == "references":
                figures["unit_inputs"] = int(words[1])
                figures["references"] = int(words[3])
            elif words[0] == "hold_uncertainty" and len(words) == 2:
                figures["hold_uncertainty"] = float(words[1])
            elif words[0] == "register_latency" and len(words) == 6 \
                    and words[2] == "least" and words[4] == "most":
                figures["latency"][words[1]] = (float(words[3]), float(words[5]))
            elif words[0] == "reference_latency" and len(words) == 4:
                figures["reference"].setdefault(words[1], []).append((float(words[2]), words[3]))
            else:
                problems.append(f"unparsed line in 6_signoff.rpt: {line}")
        except ValueError:
            problems.append(f"unparsed line in 6_signoff.rpt: {line}")
    return figures


def reference_lags(figures, problems):
    """Latest lag of a reference pin behind the earliest register, by corner.
    A reference that lags by more than the hold uncertainty hides that much
    hold slack on every unit input path, so it fails."""
    lags = {}
    for key in ("unit_inputs", "references", "hold_uncertainty"):
        if key not in figures:
            problems.append(f"6_signoff.rpt gives no {key}")
    if "unit_inputs" not in figures or "hold_uncertainty" not in figures:
        return lags
    if figures["unit_inputs"] > 0 and figures["references"] == 0:
        problems.append("unit inputs without a reference pin")
    for corner in CORNERS:
        if corner not in figures["latency"]:
            problems.append(f"no register latency for corner {corner}")
            continue
        least = figures["latency"][corner][0]
        references = figures["reference"].get(corner, [])
        if len(references) != figures["references"]:
            problems.append(f"{len(references)} of {figures['references']} reference latencies "
                            f"for corner {corner}")
        if not references:
            continue
        lag, pin = max((latency - least, pin) for latency, pin in references)
        lags[corner] = lag
        if lag > figures["hold_uncertainty"]:
            problems.append(f"{corner} reference {pin} {lag:.1f} ps after the earliest register, "
                            f"over the hold uncertainty of {figures['hold_uncertainty']:.1f} ps")
    return lags


def route_violations(text, problems):
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        problems.append("no violation count in the detailed route log")
        return None
    return int(counts[-1])


def main():
    parser = argparse.ArgumentParser(description="Fail on any miss of a routed layout.")
    parser.add_argument("top")
    parser.add_argument("flow", type=Path, help="flow work folder")
    parser.add_argument("--period", type=float, required=True, help="clock period, ps")
    parser.add_argument("--summary", type=Path, required=True)
    args = parser.parse_args()

    problems = []
    base = Path("asap7") / args.top / "base"
    reports = args.flow / "reports" / base
    logs = args.flow / "logs" / base

    # Routing and router DRC
    figures = {"corners": {}}
    text = read(reports / "6_signoff.rpt", problems)
    if text is not None:
        figures = parse_signoff(text, problems)
    for key in ("signal_nets", "routed_nets", "design_routed", "period"):
        if key not in figures:
            problems.append(f"6_signoff.rpt gives no {key}")
    nets = figures.get("signal_nets", 0)
    routed = figures.get("routed_nets", 0)
    if nets == 0 or routed != nets or figures.get("design_routed") != 1:
        problems.append(f"{nets - routed} of {nets} nets unrouted")

    violations = None
    text = read(logs / "5_2_route.log", problems)
    if text is not None:
        violations = route_violations(text, problems)
    drc_report = read(reports / "5_route_drc.rpt", problems)
    if drc_report is not None and drc_report.strip():
        problems.append(f"5_route_drc.rpt lists {drc_report.count('violation type')} violations")
    if violations:
        problems.append(f"{violations} router DRC violations")

    # Clock and slack by corner
    if "period" in figures and figures["period"] != args.period:
        problems.append(f"clock period {figures['period']} ps, not {args.period} ps")
    for corner in CORNERS:
        slack = figures["corners"].get(corner)
        if slack is None:
            problems.append(f"no slack for corner {corner}")
            continue
        for key, value in slack.items():
            if value < 0:
                problems.append(f"{corner} {key} {value:.1f} ps")

    # Hold reference of the unit inputs against the earliest register
    lags = reference_lags(figures, problems)

    # Summary row
    row = [args.top, str(routed), str(nets), "-" if violations is None else str(violations)]
    for corner in CORNERS:
        slack = figures["corners"].get(corner, {})
        row += [f"{slack[key]:.1f}" if key in slack else "-"
                for key in ("setup_wns", "setup_tns", "hold_wns")]
    row += [f"{lags[corner]:.1f}" if corner in lags else "-" for corner in CORNERS]
    row.append("pass" if not problems else "FAIL")
    args.summary.write_text(" ".join(row) + "\n")

    for problem in problems:
        print(f"{args.top}: {problem}")
    print(" ".join(row))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
