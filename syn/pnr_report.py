#!/usr/bin/env python3
"""Summary of Nagoya-BF unit layouts from the OpenROAD flow's reports."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SIGNOFF_LINE = re.compile(r"^(setup_wns|hold_wns) (\w+) (-?[0-9.]+(?:e[+-]?[0-9]+)?)$|^unrouted_nets ([0-9]+)$")


class ReportError(Exception):
    pass


def metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return json.loads(path.read_text())


def metric(values, key, path):
    if key not in values:
        raise ReportError(f"no {key} in {path}")
    return values[key]


def signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        if match.group(4) is not None:
            unrouted = int(match.group(4))
        else:
            slack[(match.group(1), match.group(2))] = float(match.group(3))
    for corner in CORNERS:
        for check in ("setup_wns", "hold_wns"):
            if (check, corner) not in slack:
                raise ReportError(f"no {check} at {corner} in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {path}")
    return slack, unrouted


def unit_row(base, unit):
    work = base / unit
    logs = work / "logs" / "ihp-sg13g2" / unit / "base"
    reports = work / "reports" / "ihp-sg13g2" / unit / "base"

    final = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    slack, unrouted = signoff(reports / "6_nbf_signoff.rpt")
    commit_file = work / "commit.txt"
    if not commit_file.is_file():
        raise ReportError(f"missing {commit_file}")

    row = {
        "unit": unit,
        "commit": " ".join(commit_file.read_text().split()),
        "cells": int(metric(final, "finish__design__instance__count__stdcell", logs)),
        "macros": int(metric(final, "finish__design__instance__count__macros", logs)),
        "area": float(metric(final, "finish__design__instance__area", logs)),
        "drc": int(metric(route, "detailedroute__route__drc_errors", logs)),
        "unrouted": unrouted,
    }
    for corner in CORNERS:
        row[f"setup_{corner}"] = slack[("setup_wns", corner)]
        row[f"hold_{corner}"] = slack[("hold_wns", corner)]
    row["met"] = (
        row["drc"] == 0
        and row["unrouted"] == 0
        and all(row[f"{check}_{corner}"] >= 0 for check in ("setup", "hold") for corner in CORNERS)
    )
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py BUILD_DIR UNIT...")
    base = Path(sys.argv[1])
    header = ("unit", "cells", "macros", "area um2", "setup slow", "setup fast",
              "hold slow", "hold fast", "DRC", "unrouted", "result", "commit")
    print("{:<14} {:>7} {:>6} {:>10} {:>10} {:>10} {:>9} {:>9} {:>5} {:>8}  {:<6} {}".format(*header))
    failed = False
    for unit in sys.argv[2:]:
        try:
            r = unit_row(base, unit)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"{unit:<14} FAIL: {error}")
            failed = True
            continue
        verdict = "met" if r["met"] else "FAIL"
        failed |= not r["met"]
        print(f"{unit:<14} {r['cells']:>7} {r['macros']:>6} {r['area']:>10.0f} "
              f"{r['setup_slow']:>10.3f} {r['setup_fast']:>10.3f} {r['hold_slow']:>9.3f} "
              f"{r['hold_fast']:>9.3f} {r['drc']:>5} {r['unrouted']:>8}  {verdict:<6} {r['commit']}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
