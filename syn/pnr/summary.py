#!/usr/bin/env python3

import json
import pathlib
import sys


def main():
    work, nickname = pathlib.Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / nickname / "base"
    route = json.loads((logs / "5_2_route.json").read_text())
    finish = json.loads((logs / "6_report.json").read_text())
    drc = route["detailedroute__route__drc_errors"]

    rows = [
        ("worst setup slack", finish["finish__timing__setup__ws"], "ps"),
        ("setup total negative slack", finish["finish__timing__setup__tns"], "ps"),
        ("worst hold slack", finish["finish__timing__hold__ws"], "ps"),
        ("hold total negative slack", finish["finish__timing__hold__tns"], "ps"),
        ("core area", finish["finish__design__core__area"], "um2"),
        ("utilization", 100.0 * finish["finish__design__instance__utilization"], "%"),
        ("standard-cell area", finish["finish__design__instance__area__stdcell"], "um2"),
        ("macro area", finish["finish__design__instance__area__macros"], "um2"),
        ("DRC violations after detailed route", drc, None),
    ]

    print(f"{nickname} after routing, worst of the slow (WC) and fast (BC) corners")
    for label, value, unit in rows:
        if unit is None:
            print(f"  {label:38s} {value:10d}")
        else:
            print(f"  {label:38s} {value:12.1f} {unit}")

    # Violations left by the router fail the run.
    sys.exit(1 if drc else 0)


if __name__ == "__main__":
    main()
