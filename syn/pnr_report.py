#!/usr/bin/env python3
"""Layout results of each unit from the flow's metrics and the OpenSTA logs."""
import json
import os
import re
import sys


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"missing {path}")
    return open(path).read()


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise Missing(f"metric {key} missing in {path}")
    return data[key]


def slacks(path, corner):
    """Worst slack and TNS of setup (max) and hold (min) from one OpenSTA log."""
    text = read(path)
    if f"section: corner\ncorner {corner}\n" not in text:
        raise Missing(f"{path} is not timed at corner {corner}")
    values = {}
    for key, label in (("worst", "worst slack"), ("tns", "tns")):
        for delay in ("max", "min"):
            match = re.search(rf"^{label} {delay}\s+(-?[\d.]+)\s*$", text, re.M)
            if not match:
                raise Missing(f"'{label} {delay}' not parsed in {path}")
            values[key, delay] = float(match.group(1))
    return values


def unit_row(work, unit):
    logs = f"{work}/logs/asap7/bry_top/{unit}"
    results = f"{work}/results/asap7/bry_top/{unit}"
    route_log = read(f"{logs}/5_2_route.log")
    if not os.path.isfile(f"{results}/6_final.odb"):
        raise Missing(f"missing {results}/6_final.odb")
    routed = "Complete detail routing" in route_log and "unrouted nets" not in route_log
    slow = slacks(f"{logs}/sta_WC.log", "WC")
    fast = slacks(f"{logs}/sta_BC.log", "BC")
    return {
        "cells": int(metric(f"{logs}/6_report.json", "finish__design__instance__count__stdcell")),
        "area": float(metric(f"{logs}/6_report.json", "finish__design__instance__area__stdcell")),
        "drc": int(metric(f"{logs}/5_2_route.json", "detailedroute__route__drc_errors")),
        "routed": routed,
        "slow": slow,
        "fast": fast,
    }


def main():
    work = sys.argv[1]
    units = sys.argv[2:] or sorted(
        name for name in os.listdir(f"{work}/logs/asap7/bry_top") if name.startswith("bry_"))
    if not units:
        print("pnr: no unit laid out")
        sys.exit(1)

    print(f"{'unit':<12} {'cells':>7} {'area um2':>9} {'WNS WC':>8} {'TNS WC':>8} "
          f"{'hold BC':>8} {'setup BC':>8} {'hold WC':>8} {'DRC':>5}  routed")
    failed = False
    for unit in units:
        try:
            row = unit_row(work, unit)
        except (Missing, ValueError) as error:
            print(f"{unit:<12} FAIL {error}")
            failed = True
            continue
        slow, fast = row["slow"], row["fast"]
        print(f"{unit:<12} {row['cells']:>7} {row['area']:>9.1f} {slow['worst', 'max']:>8.1f} "
              f"{slow['tns', 'max']:>8.1f} {fast['worst', 'min']:>8.1f} {fast['worst', 'max']:>8.1f} "
              f"{slow['worst', 'min']:>8.1f} {row['drc']:>5}  {'yes' if row['routed'] else 'no'}")
        worst = min(slow["worst", "max"], slow["worst", "min"], fast["worst", "max"],
                    fast["worst", "min"])
        if worst < 0 or row["drc"] != 0 or not row["routed"]:
            failed = True
    print("pnr: fail" if failed else "pnr: pass")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
