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
    antenna = route.get("detailedroute__antenna__violating__nets", 0)
    wiring = int((work / "wiring.txt").read_text().split()[0])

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
        ("nets with antenna violations", antenna, None),
        ("opens and dead ends in the wiring", wiring, None),
    ]

    print(f"{nickname} after routing, worst of the slow (WC) and fast (BC) corners")
    for label, value, unit in rows:
        if unit is None:
            print(f"  {label:38s} {value:10d}")
        else:
            print(f"  {label:38s} {value:12.1f} {unit}")

    # CHECKS
    failures = []
    if drc:
        failures.append("the router left DRC violations")
    if antenna:
        failures.append("nets have antenna violations")
    if wiring:
        failures.append("the wiring has opens or dead ends")
    if finish["finish__timing__setup__ws"] < 0:
        failures.append("setup slack is negative")
    if finish["finish__timing__hold__ws"] < 0:
        failures.append("hold slack is negative")
    for failure in failures:
        print(f"layout: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
