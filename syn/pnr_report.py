#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : post-route figures of one module from the flow's reports
# ============================================================================
import re
import sys
from pathlib import Path


def read(path):
    if not path.is_file():
        sys.exit(f"missing report {path}")
    return path.read_text(errors="replace")


def find(pattern, text, where, last=False):
    found = re.findall(pattern, text, re.M | re.S)
    if not found:
        sys.exit(f"no '{pattern}' in {where}")
    return found[-1] if last else found[0]


def main():
    work, module, lanes = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    reports = work / "reports/asap7" / module / "base"
    logs = work / "logs/asap7" / module / "base"

    # ---- Slacks per corner ---------------------------------------------------------
    corners = read(reports / "pnr_corners.rpt")
    slack = {}
    for corner, check in (("WC", "max"), ("BC", "min"), ("WC", "min"), ("BC", "max")):
        worst, total = find(rf"^{corner} {check} worst (\S+) tns (\S+)$", corners, "pnr_corners.rpt")
        slack[corner, check] = (float(worst), float(total))

    # ---- Area, cells and power -----------------------------------------------------
    final = read(logs / "6_report.log")
    area, util = find(r"^Design area (\S+) um\^2 (\S+)% utilization", final, "6_report.log", last=True)
    finish = read(reports / "6_finish.rpt")
    power = find(r"Corner: WC\s.*?^Total\s+\S+\s+\S+\s+\S+\s+(\S+)", finish + "\n", "6_finish.rpt")
    usage = {}
    for kind in ("Fill cell", "Tap cell", "Total"):
        usage[kind] = int(find(rf"^\s*{kind}\s+(\d+)\s+\S+[ \t]*$", final, "6_report.log cell usage",
                               last=True))
    cells = str(usage["Total"] - usage["Fill cell"] - usage["Tap cell"])

    # ---- Router checks -------------------------------------------------------------
    route = read(logs / "5_2_route.log")
    drc = int(find(r"Number of violations = (\d+)", route, "5_2_route.log", last=True))
    # The antenna report stays empty when the check passes, so its count is
    # read from the router's log
    read(reports / "drt_antennas.log")
    antenna = int(find(r"Found (\d+) net violations", route, "5_2_route.log", last=True))

    unrouted = int(find(r"^unrouted (\d+)$", corners, "pnr_corners.rpt"))

    setup_wns, setup_tns = slack["WC", "max"]
    hold_wns, hold_tns = slack["BC", "min"]
    row = [module, lanes, cells, area, util, f"{setup_wns:.1f}", f"{setup_tns:.1f}", f"{hold_wns:.1f}",
           f"{hold_tns:.1f}", f"{slack['WC', 'min'][0]:.1f}", f"{slack['BC', 'max'][0]:.1f}",
           f"{float(power) * 1e3:.3f}", str(drc), str(antenna), str(unrouted)]
    header = ["module", "P", "cells", "area_um2", "util_pct", "setup_wns_wc", "setup_tns_wc", "hold_wns_bc",
              "hold_tns_bc", "hold_wns_wc", "setup_wns_bc", "power_mw_wc", "drc", "antenna", "unrouted"]
    for name, value in zip(header, row):
        print(f"{name:14} {value}")
    with open(work.parent / "summary.tsv", "a") as summary:
        summary.write("\t".join(row) + "\n")

    failed = setup_wns < 0 or hold_wns < 0 or min(slack["WC", "min"][0], slack["BC", "max"][0]) < 0
    failed = failed or drc > 0 or antenna > 0 or unrouted > 0
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
