#!/usr/bin/env python3
"""Line, branch and cover point report from verilator_coverage output."""

import re
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def read_info(path):
    """Sum lcov line and branch records per RTL source file."""
    files = defaultdict(lambda: [0, 0, 0, 0])
    source = None
    with open(path) as info:
        for raw in info:
            line = raw.strip()
            if line.startswith("SF:"):
                name = line[3:]
                source = name[name.index("rtl/"):] if "rtl/" in name else None
            elif source is None or not line:
                continue
            elif line.startswith("DA:"):
                count = int(line[3:].split(",")[1])
                files[source][0] += 1
                files[source][1] += count > 0
            elif line.startswith("BRDA:"):
                count = line[5:].split(",")[3]
                files[source][2] += 1
                files[source][3] += count not in ("-", "0")
            elif re.match(r"(TN|FN|FNDA|FNF|FNH|LF|LH|BRF|BRH|end_of_record)\b", line):
                continue
            else:
                sys.exit(f"coverage_report: unparsed line in {path}: {line}")
    return files


def read_points(path):
    """Sum cover property and covergroup bin counts by instance path.

    Verilator already folds the two link-layer instances into one point. Its
    module names carry a suffix for each parameter set (bry_reorder_sva__R80),
    so a point is keyed by its instance path, which is the same in every
    configuration, and named by its module without the suffix.
    """
    points = defaultdict(int)
    names = {}
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as data:
        for raw in data:
            raw = raw.rstrip("\n")
            if raw.startswith("#") or not raw:
                continue
            match = record.match(raw)
            if not match:
                sys.exit(f"coverage_report: unparsed line in {path}: {raw}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            kind = fields.get("t")
            if kind not in ("user", "covergroup"):
                continue
            module = fields["page"].split("/", 1)[1].split("__", 1)[0]
            key = fields["h"]
            names[key] = module + "." + (fields["o"] if kind == "user" else fields["h"])
            points[key] += int(match.group(2))

    # Name a point by its instance path where two share a module and label
    count = defaultdict(int)
    for name in names.values():
        count[name] += 1
    return {(names[key] if count[names[key]] == 1 else unescape(key)): hits
            for key, hits in points.items()}


def unescape(path):
    """Undo Verilator's escapes of generate block names (g_ch__BRA__*__KET__)."""
    for escaped, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
        path = path.replace(escaped, plain)
    return path


def read_records(path):
    """Split a coverage file into its records, each a list of fields and a count."""
    record = re.compile(r"^C '(.*)' (\d+)$")
    records = []
    with open(path, encoding="latin-1") as data:
        for raw in data:
            raw = raw.rstrip("\n")
            if raw.startswith("#") or not raw:
                continue
            match = record.match(raw)
            if not match:
                sys.exit(f"coverage_report: unparsed line in {path}: {raw}")
            fields = [item.split("\x02", 1) for item in match.group(1).split("\x01") if item]
            records.append((fields, int(match.group(2))))
    return records


def page_shapes(records):
    """Map each module page to the set of its points, described without the page."""
    shapes = defaultdict(set)
    for fields, _ in records:
        page = dict(fields).get("page", "")
        shapes[page].add(tuple((key, value) for key, value in fields if key != "page"))
    return {page: frozenset(points) for page, points in shapes.items()}


def base_module(page):
    return page.split("/", 1)[-1].split("__", 1)[0]


def align(reference, source, output):
    """Give the pages of another configuration the names of the reference's pages.

    A module whose parameters differ between two builds gets a page of its own
    in each (bry_reorder__R100, bry_reorder__R80), and the lcov export keeps
    the branches of the two pages apart. A page of the source that the
    reference lacks is renamed to the one reference page of the same module,
    missing from the source, that holds exactly the same points. Any other
    page stays apart and is counted on its own.
    """
    ref_shapes = page_shapes(read_records(reference))
    records = read_records(source)
    src_shapes = page_shapes(records)
    mapping = {}
    apart = []
    for page, shape in src_shapes.items():
        if page in ref_shapes:
            continue
        matches = [ref_page for ref_page, ref_shape in ref_shapes.items()
                   if ref_page not in src_shapes and base_module(ref_page) == base_module(page)
                   and ref_shape == shape]
        if len(matches) == 1:
            mapping[page] = matches[0]
        else:
            apart.append(page)
    with open(output, "w", encoding="latin-1") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in records:
            text = "\x01".join(
                key + "\x02" + (mapping.get(value, value) if key == "page" else value)
                for key, value in fields)
            out.write(f"C '\x01{text}' {count}\n")
    print(f"coverage_report: {source}: {len(mapping)} pages renamed to the reference's, "
          f"{len(apart)} kept apart{': ' + ', '.join(sorted(apart)) if apart else ''}")


def read_exclusions(path="dv/coverage.vlt"):
    """Read the excluded cover points and their reasons."""
    excluded = {}
    with open(path) as config:
        for raw in config:
            line = raw.strip()
            if not line.startswith("// point "):
                continue
            fields = line[len("// point "):].split(None, 1)
            if len(fields) != 2:
                sys.exit(f"coverage_report: exclusion without a reason in {path}: {line}")
            excluded[fields[0]] = fields[1]
    return excluded


def rtl_sources(path="rtl/bry.f"):
    """List the RTL files of the file list."""
    with open(path) as flist:
        names = [line.split("#")[0].strip() for line in flist]
    return [name for name in names if name.endswith(".sv")]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "--align":
        align(sys.argv[2], sys.argv[3], sys.argv[4])
        return 0
    dat, info = sys.argv[1], sys.argv[2]
    files = read_info(info)
    points = read_points(dat)
    ok = True

    # Report lines and branches per file
    print(f"{'file':40} {'lines':>13} {'branches':>13}")
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        lines, lines_hit, branches, branches_hit = files[name]
        totals = [a + b for a, b in zip(totals, files[name])]
        print(f"{name:40} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}%"
              f" {branches_hit:5}/{branches:<5} {percent(branches_hit, branches):5.1f}%")
    # Name the modules that Verilator gave no point, such as those of continuous assignments only
    bare = [name for name in rtl_sources()
            if name not in files and "/if/" not in name and not name.endswith("_pkg.sv")]
    if bare:
        print("no line or branch point in " + ", ".join(bare))
    line_pct = percent(totals[1], totals[0])
    branch_pct = percent(totals[3], totals[2])
    print(f"{'total':40} {totals[1]:5}/{totals[0]:<5} {line_pct:5.1f}%"
          f" {totals[3]:5}/{totals[2]:<5} {branch_pct:5.1f}%")
    if not files:
        print("coverage_report: no RTL file in the coverage data")
        ok = False
    if line_pct < LINE_TARGET:
        print(f"coverage_report: line coverage {line_pct:.1f}% is below {LINE_TARGET}%")
        ok = False
    if branch_pct < BRANCH_TARGET:
        print(f"coverage_report: branch coverage {branch_pct:.1f}% is below {BRANCH_TARGET}%")
        ok = False

    # Report every cover point
    print()
    print(f"{'cover point':50} {'hits':>10}")
    missed = []
    excluded = read_exclusions()
    for name in sorted(excluded):
        if name not in points:
            print(f"coverage_report: excluded cover point {name} is not in the coverage data")
            ok = False
    for name in sorted(points):
        count = points[name]
        note = f"  excluded: {excluded[name]}" if name in excluded else ""
        print(f"{name:50} {count:10}{note}")
        if count == 0 and name not in excluded:
            missed.append(name)
    hit = sum(1 for count in points.values() if count)
    print(f"cover points: {hit} hit, {len(missed)} missed, "
          f"{sum(1 for name in excluded if name in points and points[name] == 0)} excluded")
    if not points:
        print("coverage_report: no cover point in the coverage data")
        ok = False
    for name in missed:
        print(f"coverage_report: cover point {name} was never hit")
    if missed:
        ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
