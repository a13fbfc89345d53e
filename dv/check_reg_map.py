#!/usr/bin/env python3
"""Register map check of the testbench package and the model against the C header."""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

HEADER_DEFINE = re.compile(r"#define\s+(BRY_[A-Z0-9_]+)\s+(0x[0-9A-Fa-f]+|[0-9]+)u\s*$")
HEADER_GUARD = re.compile(r"(#ifndef\s+BRY_REGS_H|#define\s+BRY_REGS_H|#endif)\s*$")
HEADER_COMMENT = re.compile(r"/\*.*\*/\s*$")

PACKAGE_PARAM = re.compile(
    r"localparam\s+(int|logic\s*\[\s*(\d+)\s*:\s*0\s*\])\s+([A-Z][A-Z0-9_]*)\s*=\s*(.+?)\s*;\s*$")
PACKAGE_LITERAL = re.compile(r"(?:(\d+)'([hd]))?([0-9A-Fa-f_]+)$")
PACKAGE_NAME = re.compile(r"[A-Z][A-Z0-9_]*$")
PACKAGE_OTHER = re.compile(r"(package\s+bry_regs_pkg\s*;|endpackage|//.*)\s*$")

MODEL_ENTRY = re.compile(
    r'\(\s*(0x[0-9A-Fa-f]+),\s*"([A-Z0-9_]+)",\s*"(RW|RO|RC)",\s*(0x[0-9A-Fa-f]+|\d+),'
    r'\s*(0x[0-9A-Fa-f]+|\d+)\s*\),\s*$')
MODEL_UNMAPPED = re.compile(r"UNMAPPED\s*=\s*\[([0-9A-Fa-fx,\s]*)\]\s*$")


class MapError(Exception):
    pass


def read_header(path):
    """Name (without BRY_) to value of every #define with a value."""
    values = {}
    errors = []
    with open(path) as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or HEADER_COMMENT.match(line) or HEADER_GUARD.match(line):
                continue
            match = HEADER_DEFINE.match(line)
            if not match:
                errors.append(f"{path}:{number}: unparsed line: {line}")
                continue
            name = match.group(1)[len("BRY_"):]
            if name in values:
                errors.append(f"{path}:{number}: {match.group(1)} defined twice")
            values[name] = int(match.group(2), 0)
    return values, errors


def package_value(literal, width):
    """Value of a sized or plain SystemVerilog literal, checked against the declared width."""
    match = PACKAGE_LITERAL.match(literal)
    if not match:
        return None
    size, base, digits = match.groups()
    digits = digits.replace("_", "")
    if base is None and not digits.isdigit():
        return None
    value = int(digits, 16 if base == "h" else 10)
    if size is not None and width is not None and int(size) != width:
        raise MapError(f"literal {literal} is {size} bits wide in a {width}-bit parameter")
    if width is not None and value >= 1 << width:
        raise MapError(f"literal {literal} does not fit {width} bits")
    return value


def read_package(path):
    """Name to value of every literal localparam, and name to target of every alias."""
    values = {}
    aliases = {}
    errors = []
    with open(path) as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or PACKAGE_OTHER.match(line):
                continue
            match = PACKAGE_PARAM.match(line)
            if not match:
                errors.append(f"{path}:{number}: unparsed line: {line}")
                continue
            kind, msb, name, literal = match.groups()
            width = int(msb) + 1 if kind != "int" else None
            if name in values or name in aliases:
                errors.append(f"{path}:{number}: {name} declared twice")
                continue
            try:
                value = package_value(literal, width)
            except MapError as error:
                errors.append(f"{path}:{number}: {name}: {error}")
                continue
            if value is not None:
                values[name] = value
            elif PACKAGE_NAME.match(literal):
                aliases[name] = literal
            else:
                errors.append(f"{path}:{number}: unparsed value of {name}: {literal}")
    return values, aliases, errors


def read_model(path):
    """Register table and unmapped addresses of the transaction model."""
    registers = []
    unmapped = None
    errors = []
    inside = False
    with open(path) as text:
        for number, line in enumerate(text, 1):
            stripped = line.strip()
            if stripped.startswith("REGISTERS = ["):
                inside = True
                continue
            if inside:
                if stripped == "]":
                    inside = False
                    continue
                match = MODEL_ENTRY.match(stripped)
                if not match:
                    errors.append(f"{path}:{number}: unparsed line: {stripped}")
                    continue
                offset, name, access, reset, mask = match.groups()
                registers.append((int(offset, 0), name, access, int(reset, 0), int(mask, 0)))
                continue
            if stripped.startswith("UNMAPPED"):
                match = MODEL_UNMAPPED.match(stripped)
                if not match:
                    errors.append(f"{path}:{number}: unparsed line: {stripped}")
                    continue
                unmapped = [int(item, 0) for item in match.group(1).split(",") if item.strip()]
    if not registers:
        errors.append(f"{path}: no REGISTERS table")
    if unmapped is None:
        errors.append(f"{path}: no UNMAPPED list")
    return registers, unmapped or [], errors


def compare_package(header, package, aliases):
    errors = []
    for name in sorted(set(header) - set(package)):
        errors.append(f"BRY_{name} is in the header but not in the package")
    for name in sorted(set(package) - set(header)):
        errors.append(f"{name} is in the package but not in the header")
    for name in sorted(set(header) & set(package)):
        if header[name] != package[name]:
            errors.append(f"{name}: header 0x{header[name]:X}, package 0x{package[name]:X}")
    for name, target in sorted(aliases.items()):
        if target not in package:
            errors.append(f"{name} names {target}, which is not a register or field of the package")
    return errors


def compare_model(header, registers, unmapped):
    errors = []
    unmasked = []

    # Take a name as a register when the header gives its reset value
    offsets = {name: value for name, value in header.items()
               if f"{name}_RESET" in header}
    for name in header:
        if name in offsets or name.endswith(("_SHIFT", "_MASK", "_RESET")):
            continue
        if not name.startswith(("LSM_", "HS_")):
            errors.append(f"BRY_{name} is neither a field, a STATUS value nor a register "
                          f"with a reset value")

    # Match the model's table by name
    names = [name for _, name, _, _, _ in registers]
    for name in sorted(set(offsets) - set(names)):
        errors.append(f"BRY_{name} is in the header but not in the model's table")
    for name in sorted(set(names) - set(offsets)):
        errors.append(f"{name} is in the model's table but not in the header")
    if len(set(names)) != len(names):
        errors.append("the model's table names a register twice")

    # Compare offsets, reset values and implemented bits
    for offset, name, _, reset, mask in registers:
        if name not in offsets:
            continue
        if offset != offsets[name]:
            errors.append(f"{name}: header offset 0x{offsets[name]:03X}, model 0x{offset:03X}")
        if reset != header[f"{name}_RESET"]:
            errors.append(f"{name}: header reset 0x{header[f'{name}_RESET']:X}, model 0x{reset:X}")

        # Implemented bits are a settings mask or the union of the field masks
        fields = [value for field, value in header.items()
                  if field.startswith(f"{name}_") and field.endswith("_MASK")]
        if fields:
            bits = 0
            for value in fields:
                bits |= value
            if mask != bits:
                errors.append(f"{name}: header bits 0x{bits:X}, model 0x{mask:X}")
        else:
            unmasked.append(name)

    if unmasked:
        print(f"reg_map: the header gives no bits of {len(unmasked)} registers, so their model bits "
              f"are not compared: {' '.join(unmasked)}")
    for address in unmapped:
        hits = [name for name, value in offsets.items() if value == address]
        if hits:
            errors.append(f"model's unmapped address 0x{address:03X} is {hits[0]} in the header")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", default=os.path.join(ROOT, "sw", "bry_regs.h"))
    parser.add_argument("--package", default=os.path.join(ROOT, "dv", "tb", "bry_regs_pkg.sv"))
    parser.add_argument("--model", default=os.path.join(ROOT, "dv", "model", "bry_model.py"))
    args = parser.parse_args()

    # Read every source
    errors = []
    try:
        header, header_errors = read_header(args.header)
        package, aliases, package_errors = read_package(args.package)
        registers, unmapped, model_errors = read_model(args.model)
    except OSError as error:
        print(f"FAIL reg_map: {error}")
        return 1
    errors += header_errors + package_errors + model_errors
    print(f"reg_map: {len(header)} definitions in {args.header}")
    print(f"reg_map: {len(package)} parameters and {len(aliases)} aliases in {args.package}")
    print(f"reg_map: {len(registers)} registers and {len(unmapped)} unmapped addresses in {args.model}")
    if not header or not package:
        errors.append("nothing to compare")

    # Compare by name
    errors += compare_package(header, package, aliases)
    errors += compare_model(header, registers, unmapped)
    for alias, target in sorted(aliases.items()):
        print(f"reg_map: {alias} stands for {target}")

    # Report
    for error in errors:
        print(f"FAIL reg_map: {error}")
    if errors:
        print(f"reg_map: {len(errors)} differences or unparsed lines")
        return 1
    print(f"reg_map: {len(header)} names agree, {len(registers)} model registers agree")
    print("PASS reg_map")
    return 0


if __name__ == "__main__":
    sys.exit(main())
