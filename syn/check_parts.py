#!/usr/bin/env python3
"""Layout part coverage check"""

import argparse
import os
import re
import sys
import time

from flow_query import CONFIG, ROOT, FlowError, make_settings, run_yosys

TOP = "bry_top"
NAME = re.compile(r"[A-Za-z_][A-Za-z0-9_]*$")

# Keywords of the RTLIL that write_rtlil prints, by where they may stand
FILE_WORDS = {"autoidx", "attribute", "module"}
MODULE_WORDS = {"attribute", "parameter", "wire", "memory", "connect", "cell", "process", "end"}
CELL_WORDS = {"attribute", "parameter", "connect", "end"}
PROCESS_WORDS = {"attribute", "assign", "switch", "case", "sync", "update", "memwr", "end"}


class PartError(Exception):
    pass


class Module:
    def __init__(self, name, blackbox):
        self.name = name
        self.blackbox = blackbox
        self.cells = []
        self.processes = 0


def flow_settings():
    """Layout parts and defines of syn/config.mk, as make evaluates them."""
    return make_settings({"parts": "BRY_LAYOUT_PARTS", "defines": "VERILOG_DEFINES"})


def elaborate(parts, defines, work):
    """Elaborate bry_top and the wrappers, and write both as RTLIL."""
    wrappers = [f"{part}_flat" for part in parts]
    sources = ["syn/bry_macros_bb.sv"] + [f"syn/{wrapper}.sv" for wrapper in wrappers]
    tops = " ".join(f"--top {top}" for top in [TOP] + wrappers)
    wrapper_il = os.path.join(work, "wrappers.il")
    top_il = os.path.join(work, f"{TOP}.il")
    log = os.path.join(work, "yosys.log")

    # Keep the hierarchy, which read_slang otherwise flattens, as the layout flow does
    script = "; ".join([
        f"read_slang {' '.join(defines)} --keep-hierarchy --ignore-assertions "
        f"-f rtl/bry.f {' '.join(sources)} {tops}",
        f"select {' '.join(wrappers)}",
        f"write_rtlil -selected {wrapper_il}",
        "select -clear",
        f"hierarchy -check -top {TOP}",
        "proc",
        "opt_clean",
        f"write_rtlil {top_il}",
    ])
    run_yosys(script, log, 900, "yosys")
    return wrapper_il, top_il


def read_rtlil(path):
    """Modules of an RTLIL file with their cells, as name to Module."""
    modules = {}
    module = None
    cell = False
    depth = 0
    blackbox = False
    with open(path) as text:
        for number, line in enumerate(text, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            word = words[0]
            if depth:
                allowed = PROCESS_WORDS
            elif cell:
                allowed = CELL_WORDS
            elif module:
                allowed = MODULE_WORDS
            else:
                allowed = FILE_WORDS
            if word not in allowed:
                raise PartError(f"{path}:{number}: unparsed line: {line.rstrip()}")

            # Follow processes and switches down to their end
            if depth:
                depth += {"switch": 1, "end": -1}.get(word, 0)
                continue

            # Close a cell or a module
            if word == "end":
                if cell:
                    cell = False
                else:
                    module = None
                continue

            # Open a module, a cell or a process
            if word == "module" and len(words) == 2:
                name = words[1].lstrip("\\")
                if name in modules:
                    raise PartError(f"{path}:{number}: module {name} appears twice")
                module = modules[name] = Module(name, blackbox)
                blackbox = False
            elif word == "cell" and module and len(words) == 3:
                module.cells.append((words[1], words[2].lstrip("\\")))
                cell = True
            elif word == "process" and module:
                module.processes += 1
                depth = 1
            elif word == "attribute" and not module and words[1:2] == ["\\blackbox"]:
                blackbox = blackbox or words[2:] not in (["0"], ["1'0"])
            elif word in ("module", "cell"):
                raise PartError(f"{path}:{number}: unparsed line: {line.rstrip()}")
    if module or cell or depth:
        raise PartError(f"{path}: ends inside a module")
    return modules


def base_name(module, path):
    """Source module of an instance that read_slang named <module>$<path>."""
    if module == path:
        return module
    suffix = f"${path}"
    if module.endswith(suffix) and len(module) > len(suffix):
        return module[:-len(suffix)]
    raise PartError(f"module {module} of instance {path} is not named <module>${path}")


def part_modules(parts, wrappers, design):
    """Source modules that each part's wrapper instantiates."""
    found = {}
    for part in parts:
        wrapper = wrappers.get(f"{part}_flat")
        if wrapper is None:
            raise PartError(f"{part}_flat is not in the wrapper RTLIL")
        names = []
        for kind, instance in wrapper.cells:
            if kind.startswith("$"):
                continue
            kind = kind.lstrip("\\")
            if kind in design and design[kind].blackbox:
                names.append(kind)
            else:
                names.append(base_name(kind, f"{part}_flat.{instance}"))
        if not names:
            raise PartError(f"syn/{part}_flat.sv instantiates no module")
        found[part] = sorted(set(names))
    return found


def walk(design, covering):
    """Every instance below bry_top as (path, source module, own cells, inside a part,
    outermost part instance)."""
    if TOP not in design:
        raise PartError(f"{TOP} is not in the design RTLIL")
    instances = []
    stack = [(TOP, TOP, False)]
    while stack:
        path, name, inside = stack.pop()
        module = design[name]
        base = name if module.blackbox else base_name(name, path)
        if module.processes:
            raise PartError(f"{path} ({base}) keeps {module.processes} processes after proc")
        root = not inside and base in covering
        inside = inside or root

        # Count own cells and descend into user modules
        count = 0
        for kind, instance in module.cells:
            if kind.startswith("$"):
                count += 1
                continue
            kind = kind.lstrip("\\")
            child = design.get(kind)
            if child is None:
                raise PartError(f"{path}.{instance} is of the unknown module {kind}")
            if child.blackbox:
                count += 1
            stack.append((f"{path}.{instance}", kind, inside))
        instances.append((path, base, count, inside, root))
    return sorted(instances)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", metavar="DIR", default=os.path.join(ROOT, "build", "parts"),
                        help="folder for the Yosys log and RTLIL")
    parser.add_argument("--part", action="append", default=[], metavar="NAME",
                        help="count another wrapper syn/NAME_flat.sv as a layout part")
    args = parser.parse_args()
    start = time.monotonic()

    # Read the part list
    errors = []
    try:
        settings = flow_settings()
    except FlowError as error:
        print(f"FAIL parts: {error}")
        return 1
    parts = settings["parts"]
    print(f"parts: BRY_LAYOUT_PARTS of {CONFIG} lists {len(parts)} parts")
    if args.part:
        print(f"parts: {len(args.part)} more from the command line: {' '.join(args.part)}")
        parts = parts + args.part
    if not parts:
        errors.append("BRY_LAYOUT_PARTS is empty or not defined")
    for part in sorted(set(parts)):
        if not NAME.match(part):
            errors.append(f"part {part} is not a module name")
        elif parts.count(part) > 1:
            errors.append(f"part {part} is listed {parts.count(part)} times")
        elif not os.path.isfile(os.path.join(ROOT, "syn", f"{part}_flat.sv")):
            errors.append(f"part {part} has no wrapper syn/{part}_flat.sv")
    if errors:
        for error in errors:
            print(f"FAIL parts: {error}")
        return 1

    # Elaborate and read the hierarchy
    print(f"parts: yosys reads {TOP} and {len(parts)} wrappers, log in {args.work}")
    try:
        os.makedirs(args.work, exist_ok=True)
        wrapper_il, top_il = elaborate(parts, settings["defines"], args.work)
        print(f"parts: yosys done after {time.monotonic() - start:.1f} s")
        design = read_rtlil(top_il)
        wrappers = read_rtlil(wrapper_il)
        covers = part_modules(parts, wrappers, design)
        covering = {name for names in covers.values() for name in names}
        instances = walk(design, covering)
    except (OSError, PartError, FlowError) as error:
        print(f"FAIL parts: {error}")
        return 1

    # Show what each part stands for
    counts = {}
    for _, base, _, _, _ in instances:
        counts[base] = counts.get(base, 0) + 1
    for part in parts:
        found = [f"{name} ({counts.get(name, 0)} instance{'' if counts.get(name) == 1 else 's'})"
                 for name in covers[part]]
        print(f"parts: {part} is {', '.join(found)}")
        for name in covers[part]:
            if name not in counts:
                errors.append(f"module {name} of part {part} is not in the {TOP} hierarchy")
    for path, base, _, _, root in instances:
        if root:
            owners = [part for part in parts if base in covers[part]]
            print(f"parts: {path} ({base}) lies in {', '.join(owners)}")

    # Report logic outside every part
    inside_cells = sum(count for _, _, count, inside, _ in instances if inside)
    outside = [(path, base, count) for path, base, count, inside, _ in instances
               if not inside and count]
    print(f"parts: {inside_cells} cells in {sum(root for *_, root in instances)} part instances, "
          f"{sum(count for *_, count in outside)} cells in {len(outside)} instances outside")
    for path, base, count in outside:
        print(f"FAIL parts: {path} ({base}) has {count} cells outside every layout part")
    for error in errors:
        print(f"FAIL parts: {error}")
    print(f"parts: done in {time.monotonic() - start:.1f} s")
    if outside or errors:
        return 1
    print(f"PASS parts: every cell of {TOP} lies in a layout part")
    return 0


if __name__ == "__main__":
    sys.exit(main())
