#!/usr/bin/env python3
"""Draw the mutant lines once and write the mutant table.

These are deliberate test bugs. Each row is applied to a copy of rtl/ and
never to the product. A later draw only adds rows.
"""
import argparse
import csv
import pathlib
import re
import subprocess

UNITS = ["axi_sub", "axi_mgr", "pack", "replay", "protect", "reorder", "unpack", "lsm"]

# Fixed operator list, tried in order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"\+ 1\b", "- 1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
    (r"\^", "|"),
    (r"(?<![|&])&(?![&])", "|"),
    (r"(?<![|&])\|(?![|])", "&"),
]

CONTROL = re.compile(r"\b(if|case)\b|==|!=|valid|ready|state|count|credit|seq|ptr|last|full|empty|clear")
SKIP = re.compile(r"^\s*(//|`|input|output|logic|localparam|parameter|module|endmodule|import|typedef|"
                  r"assert|assume|cover|a_|bind|end|begin|else\s*begin|default|genvar|for\b)")


def candidates(paths):
    rows = []
    for path in paths:
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if "`ifndef SYNTHESIS" in stripped:
                in_assert = True
            if in_assert:
                if "`endif" in stripped:
                    in_assert = False
                continue
            if not stripped or SKIP.match(stripped):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, text.split("//")[0]):
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((path, number, kind))
                    break
    return rows


def shuf(items, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    path = pathlib.Path("/tmp/bry_mutant_random")
    path.write_bytes(source)
    lines = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={path}"], input=lines.encode(),
                         capture_output=True, check=True).stdout.decode()
    return [line for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="berehynia")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    # Collect candidate lines per unit
    by_kind = {"control": [], "data": []}
    for unit in UNITS:
        paths = sorted(pathlib.Path("rtl").glob(f"bry_{unit}*.sv"))
        for path, number, kind in candidates(paths):
            by_kind[kind].append(f"{unit}\t{path}\t{number}")

    # Draw half the lines from control logic
    half = args.count // 2
    drawn = shuf(by_kind["control"], half, args.seed + "-control")
    drawn += shuf(by_kind["data"], args.count - half, args.seed + "-data")

    table = pathlib.Path(args.table)
    existing = []
    banner = "# Deliberate test bugs. dv/mutants/run.sh applies each row to a copy of rtl/, never to the product.\n"
    if table.exists():
        lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
        existing = list(csv.reader(lines, delimiter="\t"))[1:]
    taken = {(row[2], row[3]) for row in existing}
    rows = existing
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    for entry in drawn:
        unit, path, number = entry.split("\t")
        if (path, number) in taken:
            continue
        text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        for pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                new = code[:]
                new = re.sub(pattern, replacement, code, count=1) + text[len(code):]
                break
        kind = "control" if CONTROL.search(text) else "data"
        rows.append([f"M{next_id:02d}", unit, path, number, kind, text.strip(), new.strip(), ""])
        next_id += 1

    with table.open("w", newline="") as handle:
        handle.write(banner)
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        writer.writerow(["id", "unit", "file", "line", "kind", "old", "new", "test"])
        writer.writerows(rows)
    print(f"draw: {len(rows)} rows in {table}")


if __name__ == "__main__":
    main()
