#!/usr/bin/env python3
"""Fail unless the routed block is clean: every net routed, no router DRC, no negative slack."""
import json
import sys


def fail(message):
    print(f"layout check: FAIL: {message}")
    sys.exit(1)


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: check_layout.py SIGNOFF_LOG ROUTE_METRICS CORNERS")
    signoff_log, route_metrics, corners = sys.argv[1], sys.argv[2], sys.argv[3].split()

    figures = {}
    try:
        with open(signoff_log) as handle:
            for line in handle:
                if not line.startswith("SIGNOFF "):
                    continue
                fields = line.split()
                if len(fields) == 4:
                    figures[(fields[1], fields[2])] = float(fields[3])
                elif len(fields) == 3:
                    figures[(fields[1], "")] = float(fields[2])
                else:
                    fail(f"unparsed line in {signoff_log}: {line.strip()}")
    except OSError as error:
        fail(f"cannot read {signoff_log}: {error}")

    try:
        with open(route_metrics) as handle:
            metrics = json.load(handle)
    except (OSError, ValueError) as error:
        fail(f"cannot read {route_metrics}: {error}")
    if "detailedroute__route__drc_errors" not in metrics:
        fail(f"{route_metrics} has no router DRC count")

    problems = []
    report = []
    drc = int(metrics["detailedroute__route__drc_errors"])
    report.append(f"router DRC violations {drc}")
    if drc != 0:
        problems.append(f"{drc} router DRC violations")

    for name in ("unrouted_nets", "wiring_faults"):
        if (name, "") not in figures:
            fail(f"{signoff_log} has no {name} line")
        value = int(figures[(name, "")])
        report.append(f"{name.replace('_', ' ')} {value}")
        if value != 0:
            problems.append(f"{value} {name.replace('_', ' ')}")

    for corner in corners:
        for kind in ("setup_slack", "hold_slack"):
            if (kind, corner) not in figures:
                fail(f"{signoff_log} has no {kind} line for corner {corner}")
            value = figures[(kind, corner)]
            report.append(f"{kind.replace('_', ' ')} {corner} {value:.1f} ps")
            if value < 0:
                problems.append(f"negative {kind.replace('_', ' ')} at {corner}: {value:.1f} ps")

    for line in report:
        print(f"layout check: {line}")
    if problems:
        fail("; ".join(problems))
    print("layout check: PASS")


if __name__ == "__main__":
    main()
