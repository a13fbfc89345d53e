#!/usr/bin/env python3
"""Layout results of each unit from the flow's logs and metrics and the OpenSTA logs."""
import glob
import json
import os
import re
import sys

SECTIONS = {
    "corner": [r"corner (?P<corner>\w+)"],
    "worst slack": [r"worst slack max (?P<ws_max>-?[\d.]+)", r"worst slack min (?P<ws_min>-?[\d.]+)"],
    "total negative slack": [r"tns max (?P<tns_max>-?[\d.]+)", r"tns min (?P<tns_min>-?[\d.]+)"],
    "design rule violations": [r"max slew (?P<slew>\d+)", r"max capacitance (?P<cap>\d+)"],
}


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"missing {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise Missing(f"metric {key} missing in {path}")
    return data[key]


def sections(text):
    """Split an OpenSTA log at its 'section:' lines."""
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("section: "):
            name = line[len("section: "):].strip()
            found[name] = []
        elif name is not None and line.strip():
            found[name].append(line.strip())
    return found


def timing(path, corner):
    """Slack, TNS and rule violation counts of one corner from one OpenSTA log."""
    text = read(path)
    if re.search(r"^Error", text, re.M):
        raise Missing(f"OpenSTA reported an error in {path}")
    found = sections(text)
    values = {}
    for name, patterns in SECTIONS.items():
        if name not in found:
            raise Missing(f"section '{name}' missing in {path}")
        lines = found[name]
        if len(lines) != len(patterns):
            raise Missing(f"section '{name}' in {path} has {len(lines)} lines, "
                          f"expected {len(patterns)}")
        # Every line of a section read here must parse, so a changed format
        # fails instead of passing with a default
        for line, pattern in zip(lines, patterns):
            match = re.fullmatch(pattern, line)
            if not match:
                raise Missing(f"unparsed line in section '{name}' of {path}: {line}")
            values.update(match.groupdict())
    if values.pop("corner") != corner:
        raise Missing(f"{path} is not timed at corner {corner}")
    return {key: float(value) for key, value in values.items()}


def routing(logs, results):
    """Net count, DRC count and completion of detailed routing."""
    log = read(f"{logs}/5_2_route.log")
    for text in ("Design has unrouted nets", "is not routed", "has no wires"):
        if text in log:
            raise Missing(f"'{text}' in {logs}/5_2_route.log")
    if "Complete detail routing." not in log:
        raise Missing(f"detailed routing did not complete in {logs}/5_2_route.log")
    if not os.path.isfile(f"{results}/6_final.odb"):
        raise Missing(f"missing {results}/6_final.odb")

    nets = re.search(r"^Number of nets:\s+(\d+)\s*$", log, re.M)
    if not nets:
        raise Missing(f"net count not parsed in {logs}/5_2_route.log")

    # Take the router's count after its last iteration and check it against the metric
    counts = re.findall(r"Number of violations = (\d+)\.", log)
    if not counts:
        raise Missing(f"violation count not parsed in {logs}/5_2_route.log")
    drc = int(metric(f"{logs}/5_2_route.json", "detailedroute__route__drc_errors"))
    if drc != int(counts[-1]):
        raise Missing(f"DRC metric {drc} differs from the last count {counts[-1]} in the log")
    return int(nets.group(1)), drc


def effort(logs):
    """Run time summed over the flow's steps and the peak memory of any step."""
    seconds = 0.0
    peak_kb = 0
    steps = sorted(path for path in glob.glob(f"{logs}/[0-9]_*.log") if not path.endswith(".tmp.log"))
    if not steps:
        raise Missing(f"no step logs in {logs}")
    for path in steps:
        match = re.search(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", read(path))
        if not match:
            raise Missing(f"run time not parsed in {path}")
        step_seconds = 0.0
        for field in match.group(1).split(":"):
            step_seconds = step_seconds * 60 + float(field)
        seconds += step_seconds
        peak_kb = max(peak_kb, int(match.group(2)))
    return seconds, peak_kb


def unit_row(work, unit):
    logs = f"{work}/logs/asap7/bry_top/{unit}"
    results = f"{work}/results/asap7/bry_top/{unit}"
    nets, drc = routing(logs, results)
    seconds, peak_kb = effort(logs)
    return {
        "cells": int(metric(f"{logs}/6_report.json", "finish__design__instance__count__stdcell")),
        "macros": int(metric(f"{logs}/6_report.json", "finish__design__instance__count__macros")),
        "nets": nets,
        "drc": drc,
        "slow": timing(f"{logs}/sta_WC.log", "WC"),
        "fast": timing(f"{logs}/sta_BC.log", "BC"),
        "seconds": seconds,
        "peak_kb": peak_kb,
    }


def ps(value):
    return "0" if value == 0 else f"{value:+,.1f} ps"


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py WORK [UNIT ...]")
        sys.exit(1)
    work = sys.argv[1]
    top = f"{work}/logs/asap7/bry_top"
    units = sys.argv[2:]
    if not units and os.path.isdir(top):
        units = sorted(name for name in os.listdir(top) if name.startswith("bry_"))
    if not units:
        print("pnr: no unit laid out")
        sys.exit(1)

    failed = False
    for unit in units:
        print(f"pnr: reading the reports of {unit}")
        try:
            row = unit_row(work, unit)
        except (Missing, ValueError) as error:
            print(f"| Layout of `{unit}` | FAIL: {error} |")
            failed = True
            continue
        slow, fast = row["slow"], row["fast"]
        worst = min(slow["ws_max"], slow["ws_min"], fast["ws_max"], fast["ws_min"])
        rules = slow["slew"] + slow["cap"] + fast["slew"] + fast["cap"]
        verdict = "pass" if worst >= 0 and row["drc"] == 0 and rules == 0 else "fail"
        failed = failed or verdict == "fail"
        hours, rest = divmod(int(row["seconds"]), 3600)
        print(f"| Layout of `{unit}` at 320 MHz | routed, no DRC, no negative slack, slew or "
              f"capacitance violation at WC and BC "
              f"| {verdict}: routed ({row['nets']:,} nets), {row['drc']} DRC, "
              f"setup WNS {ps(slow['ws_max'])} TNS {ps(slow['tns_max'])} at WC, "
              f"{ps(fast['ws_max'])} at BC, hold {ps(slow['ws_min'])} at WC, "
              f"{ps(fast['ws_min'])} at BC (TNS {ps(slow['tns_min'])} and {ps(fast['tns_min'])}), "
              f"{row['cells']:,} cells and {row['macros']} macros, "
              f"{int(slow['slew'])} slew and {int(slow['cap'])} capacitance violations at WC, "
              f"{int(fast['slew'])} and {int(fast['cap'])} at BC, "
              f"{hours} h {rest // 60:02d} min, peak {row['peak_kb'] / 1048576:.1f} GB "
              f"| `make pnr UNIT={unit}` |")
    print("pnr: fail" if failed else "pnr: pass")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
