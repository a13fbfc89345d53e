#!/usr/bin/env python3
"""Print cells, area, macros and worst setup paths from the flow's reports."""
import re
import sys


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def main():
    stat_path, sta_path = sys.argv[1], sys.argv[2]
    stat = open(stat_path).read()
    sta = open(sta_path).read()

    cells = re.search(r"^\s*(\d+)\s+[\d.E+-]*\s*cells\s*$", stat, re.M) or \
        re.search(r"Number of cells:\s+(\d+)", stat)
    area = re.search(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", stat)
    if not cells or not area:
        fail(f"cell count or area missing in {stat_path}")
    macros = {}
    for count, name in re.findall(r"^\s*(\d+)\s+[\d.E+-]+\s+(fake\w+)\s*$", stat, re.M):
        macros[name] = int(count)

    for section in ("worst setup paths", "worst slack", "total negative slack"):
        if f"section: {section}" not in sta:
            fail(f"section '{section}' missing in {sta_path}")
    slack = re.search(r"worst slack(?: max)?\s+(-?[\d.]+)", sta)
    tns = re.search(r"tns(?: max)?\s+(-?[\d.]+)", sta)
    if not slack or not tns:
        fail(f"worst slack or TNS not parsed in {sta_path}")

    print(f"synth: cells {cells.group(1)}")
    print(f"synth: area {area.group(1)} um^2")
    print("synth: macros " + (", ".join(f"{n} x{c}" for n, c in sorted(macros.items())) or "none"))
    print(f"synth: worst setup slack {slack.group(1)} ps at 3125 ps, TNS {tns.group(1)} ps")
    paths = sta.split("section: worst setup paths")[1].split("section: worst slack")[0]
    print("synth: worst setup endpoints")
    print(paths.strip())


if __name__ == "__main__":
    main()
