#!/usr/bin/env python3
# Usage: pnr_report.py PNR_DIR BLOCK... Prints the layout figures of each block and corner from the flow's reports.
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF_LINE = re.compile(r"^(\w+) (setup|hold) wns (-?[0-9.]+) tns (-?[0-9.]+)$")


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error
    values = {}
    for key in keys:
        if not isinstance(metrics.get(key), (int, float)):
            raise ReportError(f"no {key} in {path}")
        values[key] = metrics[key]
    return values


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    routed = None
    slack = {}
    for line in path.read_text().splitlines():
        if line.startswith("routed "):
            if line not in ("routed 0", "routed 1"):
                raise ReportError(f"cannot parse '{line}' in {path}")
            routed = line == "routed 1"
            continue
        match = SIGNOFF_LINE.match(line)
        if not match:
            raise ReportError(f"cannot parse '{line}' in {path}")
        corner, check, wns, tns = match.groups()
        # the worst slack of a corner without constrained paths is reported as 1e30
        if abs(float(wns)) > 1e20:
            raise ReportError(f"no constrained {check} paths at {corner} in {path}")
        slack[corner, check] = (float(wns), float(tns))
    if routed is None:
        raise ReportError(f"no routing line in {path}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"no {corner} {check} slack in {path}")
    return routed, slack


def block_figures(block_dir):
    designs = sorted(block_dir.glob("results/asap7/*/base"))
    if len(designs) != 1:
        raise ReportError(f"expected one design under {block_dir}/results/asap7, found {len(designs)}")
    design = designs[0].parent.name
    logs = block_dir / "logs/asap7" / design / "base"
    reports = block_dir / "reports/asap7" / design / "base"

    drc_key = "detailedroute__route__drc_errors"
    drc = read_json(logs / "5_2_route.json", [drc_key])[drc_key]
    size_keys = [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
    ]
    cells, area, utilization = read_json(logs / "6_report.json", size_keys).values()
    routed, slack = read_signoff(reports / "6_signoff.rpt")
    return design, routed, int(drc), slack, int(cells), area, utilization


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py PNR_DIR BLOCK...")
    root = Path(sys.argv[1])
    errors = []
    misses = []
    print(f"{'block':<10} {'corner':<6} {'routed':<6} {'DRC':>5} {'setup WNS':>10} {'setup TNS':>10} "
          f"{'hold WNS':>9} {'hold TNS':>9} {'cells':>7} {'area um2':>9} {'util':>5}")
    for block in sys.argv[2:]:
        try:
            design, routed, drc, slack, cells, area, utilization = block_figures(root / block)
        except ReportError as error:
            errors.append(f"{block}: {error}")
            continue
        for corner in CORNERS:
            setup_wns, setup_tns = slack[corner, "setup"]
            hold_wns, hold_tns = slack[corner, "hold"]
            print(f"{block:<10} {corner:<6} {'yes' if routed else 'no':<6} {drc:>5} {setup_wns:>10.1f} "
                  f"{setup_tns:>10.1f} {hold_wns:>9.1f} {hold_tns:>9.1f} {cells:>7} {area:>9.1f} "
                  f"{utilization * 100:>4.0f}%")
            if setup_wns < 0 or hold_wns < 0:
                misses.append(f"{block} ({design}): negative slack at {corner}")
        if not routed:
            misses.append(f"{block} ({design}): unrouted nets")
        if drc:
            misses.append(f"{block} ({design}): {drc} router DRC violations")
    for line in errors:
        print(f"ERROR {line}")
    for line in misses:
        print(f"FAIL {line}")
    print(f"pnr: {len(sys.argv) - 2 - len(errors)} blocks read, {len(errors)} unreadable, {len(misses)} misses")
    sys.exit(1 if errors or misses else 0)


if __name__ == "__main__":
    main()
