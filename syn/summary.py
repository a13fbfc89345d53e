#!/usr/bin/env python3
"""Synthesis summary from the Yosys statistics and the timing at both corners."""
import re
import sys

SECTIONS = ("corner", "worst slack", "total negative slack", "worst setup endpoints",
            "worst hold endpoints", "worst setup endpoint per unit",
            "worst hold endpoint per unit", "design rule violations", "worst setup paths",
            "worst hold paths")
ENDPOINT = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)", re.M)


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def unit_of(pin):
    match = re.match(r"(u_[a-z_]+)[./]", pin)
    return "bry_" + match.group(1)[2:] if match else "top-level port"


def read_sta(path, corner):
    """Split an OpenSTA log into its sections and check the corner."""
    text = open(path).read()
    for section in SECTIONS:
        if f"section: {section}\n" not in text:
            fail(f"section '{section}' missing in {path}")
    parts = {}
    for chunk in text.split("section: ")[1:]:
        title, _, body = chunk.partition("\n")
        parts[title] = body
    if parts["corner"].split()[:2] != ["corner", corner]:
        fail(f"{path} is not timed at corner {corner}")
    return parts


def check(parts, path, kind):
    """Return worst slack, TNS, endpoints and per-unit endpoints of one check."""
    delay = "max" if kind == "setup" else "min"
    slack = re.search(rf"^worst slack {delay}\s+(-?[\d.]+)\s*$", parts["worst slack"], re.M)
    tns = re.search(rf"^tns {delay}\s+(-?[\d.]+)\s*$", parts["total negative slack"], re.M)
    worst = ENDPOINT.findall(parts[f"worst {kind} endpoints"])
    per_unit = re.findall(r"group (\S+)\n.*?^(\S+) \(\S+\)\s+\S+\s+\S+\s+(-?[\d.]+)",
                          parts[f"worst {kind} endpoint per unit"], re.M | re.S)
    if not slack or not tns or not worst or not per_unit:
        fail(f"{kind} slack, TNS or endpoints not parsed in {path}")
    return slack.group(1), tns.group(1), worst, per_unit


def worst_path(parts, path, kind):
    paths = re.split(r"\n(?=Startpoint: )", parts[f"worst {kind} paths"])
    paths = [p for p in paths if "slack (" in p]
    if not paths:
        fail(f"no {kind} path in {path}")
    path_slack = lambda p: float(re.search(r"(-?[\d.]+)\s+slack \(", p).group(1))
    return min(paths, key=path_slack).strip()


def print_check(kind, corner, result):
    slack, tns, worst, per_unit = result
    print(f"synth: worst {kind} slack at {corner} {slack} ps at 3125 ps, TNS {tns} ps")
    print(f"synth: ten worst {kind} endpoints at {corner}")
    print(f"  {'slack':>8}  {'unit':<14}  endpoint")
    for pin, _, _, _, value in worst:
        print(f"  {value:>8}  {unit_of(pin):<14}  {pin}")
    print(f"synth: worst {kind} endpoint of each unit at {corner}")
    for group, pin, value in per_unit:
        print(f"  {value:>8}  {unit_of(group + '/'):<14}  {pin}")


def main():
    stat_path, slow_path, fast_path = sys.argv[1:4]
    stat = open(stat_path).read()

    # Take the totals from the hierarchy section when modules were kept
    total = stat.split("=== design hierarchy ===")[-1]
    cells = re.search(r"^\s*(\d+)\s+[\d.E+-]+\s+cells\s*$", total, re.M)
    area = re.search(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", total)
    if not cells or not area:
        fail(f"cell count or area missing in {stat_path}")
    macros = re.findall(r"^\s*(\d+)\s+[\d.E+-]+\s+(fake\w+)\s*$", total, re.M)
    if not macros:
        fail(f"no macros in {stat_path}")

    # Setup at the slow corner, hold at the fast one
    slow = read_sta(slow_path, "WC")
    fast = read_sta(fast_path, "BC")
    setup = check(slow, slow_path, "setup")
    hold = check(fast, fast_path, "hold")

    print(f"synth: cells {cells.group(1)}")
    print(f"synth: area {area.group(1)} um^2")
    print("synth: macros " + ", ".join(f"{name} x{count}" for count, name in macros))
    print_check("setup", "WC", setup)
    print_check("hold", "BC", hold)

    print("synth: design rule violations before buffering (WC)")
    for line in slow["design rule violations"].strip().splitlines():
        print(f"  {line}")

    print("synth: worst setup path at WC")
    print(worst_path(slow, slow_path, "setup"))
    print("synth: worst hold path at BC")
    print(worst_path(fast, fast_path, "hold"))

    # Hold is repaired by buffering during layout, so a violation here is
    # reported and left to make pnr
    if float(hold[0]) < 0:
        print(f"synth: hold at BC not met before hold buffering ({hold[1]} ps TNS)")
    else:
        print("synth: hold at BC met before hold buffering")
    if float(setup[0]) < 0:
        fail("setup at WC not met")
    print("synth: setup at WC met")


if __name__ == "__main__":
    main()
