#!/usr/bin/env python3
"""Synthesis summary from the Yosys statistics and the slow-corner timing."""
import re
import sys

SECTIONS = ("worst setup endpoints", "worst slack", "total negative slack",
            "worst endpoint per unit", "design rule violations", "worst setup paths")
ENDPOINT = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)", re.M)


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def unit_of(pin):
    match = re.match(r"(u_[a-z_]+)[./]", pin)
    return "bry_" + match.group(1)[2:] if match else "top-level port"


def main():
    stat_path, sta_path = sys.argv[1], sys.argv[2]
    stat = open(stat_path).read()
    sta = open(sta_path).read()

    # Take the totals from the hierarchy section when modules were kept
    total = stat.split("=== design hierarchy ===")[-1]
    cells = re.search(r"^\s*(\d+)\s+[\d.E+-]+\s+cells\s*$", total, re.M)
    area = re.search(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", total)
    if not cells or not area:
        fail(f"cell count or area missing in {stat_path}")
    macros = re.findall(r"^\s*(\d+)\s+[\d.E+-]+\s+(fake\w+)\s*$", total, re.M)
    if not macros:
        fail(f"no macros in {stat_path}")

    parts = {}
    for section in SECTIONS:
        if f"section: {section}\n" not in sta:
            fail(f"section '{section}' missing in {sta_path}")
    for chunk in sta.split("section: ")[1:]:
        title, _, body = chunk.partition("\n")
        parts[title] = body
    slack = re.search(r"worst slack(?: max)?\s+(-?[\d.]+)", parts["worst slack"])
    tns = re.search(r"tns(?: max)?\s+(-?[\d.]+)", parts["total negative slack"])
    worst = ENDPOINT.findall(parts["worst setup endpoints"])
    per_unit = re.findall(r"group (\S+)\n.*?^(\S+) \(\S+\)\s+\S+\s+\S+\s+(-?[\d.]+)",
                          parts["worst endpoint per unit"], re.M | re.S)
    if not slack or not tns or not worst or not per_unit:
        fail(f"slack, TNS or endpoints not parsed in {sta_path}")

    print(f"synth: cells {cells.group(1)}")
    print(f"synth: area {area.group(1)} um^2")
    print("synth: macros " + ", ".join(f"{name} x{count}" for count, name in macros))
    print(f"synth: worst setup slack {slack.group(1)} ps at 3125 ps, TNS {tns.group(1)} ps")

    print("synth: ten worst setup endpoints")
    print(f"  {'slack':>8}  {'unit':<14}  endpoint")
    for pin, _, _, _, value in worst:
        print(f"  {value:>8}  {unit_of(pin):<14}  {pin}")

    print("synth: worst setup endpoint of each unit")
    for group, pin, value in per_unit:
        print(f"  {value:>8}  {unit_of(group + '/'):<14}  {pin}")

    print("synth: design rule violations before buffering")
    for line in parts["design rule violations"].strip().splitlines():
        print(f"  {line}")

    # Print the full path of the worst group only
    paths = re.split(r"\n(?=Startpoint: )", parts["worst setup paths"])
    paths = [p for p in paths if "slack (" in p]
    if not paths:
        fail(f"no setup path in {sta_path}")
    path_slack = lambda p: float(re.search(r"(-?[\d.]+)\s+slack \(", p).group(1))
    print("synth: worst setup path")
    print(min(paths, key=path_slack).strip())


if __name__ == "__main__":
    main()
