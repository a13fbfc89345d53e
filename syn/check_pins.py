#!/usr/bin/env python3
"""Layout pin count check"""

import argparse
import glob
import json
import math
import os
import re
import sys
import tempfile

from flow_query import CONFIG, ROOT, FlowError, make_settings, run_yosys

# Die rule of syn/config.mk
TRACK = 0.048
TRACKS_PER_PIN = 2
PLACES_PER_PIN = 1.5
UTILIZATION = 0.30
# The flow puts the core 1 um inside the die when it sizes the die from the
# utilization (its default CORE_MARGIN)
UTILIZATION_MARGIN = 1.0

ENTRY = re.compile(r"([A-Za-z_][A-Za-z0-9_]*):([0-9]+)$")
CHIP_AREA = re.compile(r"\s*Chip area for top module '\\(\S+)_flat': ([0-9.]+)\s*$")

class PinError(Exception):
    pass


def flow_settings(unit):
    """Settings of syn/config.mk for one unit, as make evaluates them."""
    return make_settings({"pins": "BRY_PORT_PINS", "die": "DIE_AREA",
                          "utilization": "CORE_UTILIZATION", "defines": "VERILOG_DEFINES",
                          "files": "VERILOG_FILES"}, unit)


def listed_pins(words):
    """Unit to pin count of every BRY_PORT_PINS entry."""
    pins = {}
    errors = []
    for word in words:
        match = ENTRY.match(word)
        if not match:
            errors.append(f"unparsed BRY_PORT_PINS entry: {word}")
            continue
        unit, count = match.group(1), int(match.group(2))
        if unit in pins:
            errors.append(f"BRY_PORT_PINS lists {unit} twice")
            continue
        pins[unit] = count
    if not words:
        errors.append("BRY_PORT_PINS is empty or not defined")
    return pins, errors


def port_bits(unit, settings, work):
    """Port bits of the wrapper, elaborated by Yosys with the flow's files and defines."""
    top = f"{unit}_flat"
    report = os.path.join(work, f"{unit}.json")
    log = os.path.join(work, f"{unit}.log")
    sources = settings["files"] + [os.path.join(ROOT, "syn", "bry_macros_bb.sv")]
    script = (f"read_slang {' '.join(settings['defines'])} --ignore-assertions "
              f"{' '.join(sources)} --top {top}; tee -q -o {report} stat -json")
    run_yosys(script, log, 300, f"{top} elaboration")
    try:
        with open(report) as text:
            modules = json.load(text)["modules"]
        return int(modules[f"\\{top}"]["num_port_bits"])
    except (OSError, ValueError, KeyError, TypeError) as error:
        raise PinError(f"no port bit count of {top} in the Yosys statistics: {error}")


def read_areas(paths):
    """Unit to synthesized area from the flow's synth_stat.txt reports."""
    areas = {}
    for path in paths:
        found = None
        with open(path) as text:
            for line in text:
                match = CHIP_AREA.match(line)
                if match:
                    found = (match.group(1), float(match.group(2)))
        if found is None:
            raise PinError(f"{path}: no chip area line of a flat-port top module")
        areas[found[0]] = found[1]
        print(f"pins: {found[0]} has {found[1]:,.1f} um2 of cells and macros in {path}")
    return areas


def pin_side(pins):
    """Side of the square die with enough pin places."""
    return pins * TRACKS_PER_PIN * TRACK * PLACES_PER_PIN / 4


def pin_die(pins):
    """Side of the pin-sized die, rounded up to a whole micron as config.mk does."""
    return math.ceil(round(pin_side(pins), 6))


def places_per_pin(area, pins):
    """Two-track pin places per pin on the die sized from the utilization."""
    side = math.sqrt(area / UTILIZATION) + 2 * UTILIZATION_MARGIN
    return 4 * side / (TRACKS_PER_PIN * TRACK) / pins


def smallest_area(pins):
    """Area at and above which the utilization die leaves enough pin places."""
    core = max(pin_side(pins) - 2 * UTILIZATION_MARGIN, 0.0)
    return UTILIZATION * core * core


def die_text(words):
    """Die size of DIE_AREA for the log, or None without one."""
    if not words:
        return None
    if len(words) == 4:
        return f"{words[2]} x {words[3]} um"
    return f"'{' '.join(words)}'"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--synth-stat", action="append", default=[], metavar="FILE",
                        help="synth_stat.txt of a make pnr run, to apply the utilization rule")
    args = parser.parse_args()

    errors = []
    try:
        areas = read_areas(args.synth_stat)
        base = flow_settings("")
    except (OSError, PinError, FlowError) as error:
        print(f"FAIL pins: {error}")
        return 1
    listed, list_errors = listed_pins(base["pins"])
    errors += list_errors
    print(f"pins: BRY_PORT_PINS of {CONFIG} lists {len(listed)} units")

    # Find every wrapper
    wrappers = sorted(os.path.basename(path)[:-len("_flat.sv")]
                      for path in glob.glob(os.path.join(ROOT, "syn", "*_flat.sv")))
    for unit in sorted(set(listed) - set(wrappers)):
        errors.append(f"{unit} is in BRY_PORT_PINS but has no wrapper syn/{unit}_flat.sv")

    # Elaborate every wrapper and compare
    agreed = 0
    others = 0
    evaluated = 0
    with tempfile.TemporaryDirectory(prefix="bry_pins_") as work:
        for unit in wrappers:
            try:
                settings = flow_settings(unit)
                pins = port_bits(unit, settings, work)
            except (PinError, FlowError) as error:
                errors.append(str(error))
                print(f"pins: {unit} failed, reason below")
                continue
            die = die_text(settings["die"])
            area = areas.get(unit)

            # Check a listed unit against its wrapper and its die
            if unit in listed:
                side = pin_die(pins)
                print(f"pins: {unit} has {pins} port bits, BRY_PORT_PINS gives {listed[unit]}, "
                      f"die {die or 'none'}, the rule gives {side} x {side} um")
                if pins != listed[unit]:
                    errors.append(f"{unit}: BRY_PORT_PINS gives {listed[unit]} pins, "
                                  f"the wrapper has {pins}")
                elif settings["die"] != ["0", "0", str(side), str(side)]:
                    errors.append(f"{unit}: config.mk gives a die of {die or 'none'}, "
                                  f"the rule gives {side} x {side} um")
                elif settings["utilization"]:
                    errors.append(f"{unit}: config.mk sets CORE_UTILIZATION beside the die")
                else:
                    agreed += 1
                if area is not None:
                    evaluated += 1
                    print(f"pins: {unit} would have {places_per_pin(area, pins):.2f} places "
                          f"per pin on a 30% utilized die")
                continue

            # Report every other wrapper
            others += 1
            if die:
                sizing = f"die {die}"
            elif settings["utilization"]:
                sizing = f"{' '.join(settings['utilization'])}% utilization"
            else:
                sizing = "no die size or utilization in config.mk"
            print(f"pins: {unit} has {pins} port bits, not in BRY_PORT_PINS, {sizing}")
            if area is not None and not die:
                evaluated += 1
                ratio = places_per_pin(area, pins)
                print(f"pins: {unit} has {ratio:.2f} places per pin on a 30% utilized die")
                if ratio < PLACES_PER_PIN:
                    errors.append(f"{unit}: the die rule puts it in BRY_PORT_PINS "
                                  f"({ratio:.2f} places per pin at 30%), but it is not listed")
            elif not die and smallest_area(pins) > 0:
                print(f"pins: {unit} would need a pin-sized die below {smallest_area(pins):,.0f} "
                      f"um2 of cells and macros (not evaluated, no synthesis report)")
            elif not die:
                print(f"pins: {unit} has enough pin places on a 30% utilized die of any size")

    # Report
    print(f"pins: {agreed} of {len(listed)} listed units agree with their wrappers, "
          f"{others} other wrappers elaborated, the utilization rule applied to "
          f"{evaluated} units from synthesis reports")
    for error in errors:
        print(f"FAIL pins: {error}")
    if errors:
        print(f"pins: {len(errors)} errors")
        return 1
    print("PASS pins")
    return 0


if __name__ == "__main__":
    sys.exit(main())
