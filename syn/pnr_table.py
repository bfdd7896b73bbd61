"""One row of layout figures a unit, from the flow's reports of make pnr-<unit>.
A unit has met its targets with no DRC violation, no unrouted net and no
negative slack, and the table fails when any unit has not."""

import os
import sys

CORNERS = ("WC", "BC")
SLACKS = [f"{check}_{corner}_{figure}" for corner in CORNERS for check in ("setup", "hold") for figure in ("wns", "tns")]
COLUMNS = ["cells", "macros", "area"] + SLACKS + ["drc", "unrouted"]


def read_unit(flow_dir, unit):
    reports = os.path.join(flow_dir, "reports", "asap7", "tkv_top", f"pnr_{unit}")
    logs = os.path.join(flow_dir, "logs", "asap7", "tkv_top", f"pnr_{unit}")

    # Written by syn/pnr_corners.tcl at the end of the final report, and
    # stale if the unit was synthesized again after it
    corners_path = os.path.join(reports, "6_corners.rpt")
    netlist = os.path.join(flow_dir, "results", "asap7", "tkv_top", f"pnr_{unit}", "1_2_yosys.v")
    if os.path.getmtime(corners_path) < os.path.getmtime(netlist):
        raise ValueError("6_corners.rpt is older than the unit's netlist")
    figures = {}
    with open(corners_path) as corners:
        for line in corners:
            key, value = line.split()
            figures[key] = value

    # The router's report has one violation type line a violation, and its
    # log gives the count after every pass, so the two must agree
    with open(os.path.join(reports, "5_route_drc.rpt")) as drc:
        listed = sum(line.strip().startswith("violation type") for line in drc)
    with open(os.path.join(logs, "5_2_route.log")) as route:
        counts = [line.split("=")[1].strip(" .\n") for line in route if "Number of violations =" in line]
    if not counts:
        raise ValueError("5_2_route.log gives no violation count")
    if int(counts[-1]) != listed:
        raise ValueError(f"the router logs {counts[-1]} violations and its report lists {listed}")
    figures["drc"] = str(listed)

    missing = [key for key in COLUMNS if key not in figures]
    if missing:
        raise ValueError(f"6_corners.rpt has no {', '.join(missing)}")
    met = figures["drc"] == "0" and figures["unrouted"] == "0"
    met = met and all(float(figures[key]) >= 0 for key in SLACKS if key.endswith("wns"))
    return [figures[key] for key in COLUMNS] + ["yes" if met else "no"]


def main():
    flow_dir = os.environ["PNR_DIR"]
    print(" | ".join(["unit"] + [column.replace("_", " ") for column in COLUMNS] + ["met"]))
    failed = False
    for unit in os.environ["PNR_UNITS"].split():
        try:
            row = read_unit(flow_dir, unit)
            print(" | ".join([unit] + row))
            failed = failed or row[-1] == "no"
        except (OSError, ValueError) as error:
            print(f"{unit} | {error}")
            failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
