#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SECTIONS = ["DESIGN", "SETUP WC", "HOLD BC", "WORST PATHS WC", "WORST INTERNAL PATHS WC", "WORST PER UNIT WC",
            "CRITICAL PATH WC", "END"]


def fail(message):
    print(f"report.py: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        match = re.fullmatch(r"=== (.+) ===", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None and line.strip():
            sections[name].append(line)
    return sections


def value(lines, key, section):
    for line in lines:
        fields = line.split()
        if len(fields) == 2 and fields[0] == key:
            try:
                return float(fields[1])
            except ValueError:
                fail(f"unparsed value in {section}: {line}")
    fail(f"no {key} in {section}")


def main():
    if len(sys.argv) != 2:
        fail("usage: report.py REPORTS_DIR")
    reports = Path(sys.argv[1])
    design = reports.resolve().parent.name

    # YOSYS STATISTICS
    stat = read(reports / "synth_stat.txt")
    area = re.findall(rf"Chip area for (?:top )?module '\\?{design}':\s+([0-9.]+)", stat)
    cells = re.findall(r"^\s+([0-9]+)\s+\S+\s+cells$", stat, re.MULTILINE)
    if not area or not cells:
        fail(f"synth_stat.txt has no cell count or chip area for {design}")

    # STA REPORT
    sections = split_sections(read(reports / "ag_timing.rpt"))
    for name in SECTIONS:
        if name not in sections:
            fail(f"ag_timing.rpt has no section {name}")
    for name in SECTIONS[:-1]:
        if not sections[name]:
            fail(f"ag_timing.rpt section {name} is empty")

    setup = value(sections["SETUP WC"], "worst_slack", "SETUP WC")
    tns = value(sections["SETUP WC"], "tns", "SETUP WC")
    hold = value(sections["HOLD BC"], "worst_slack", "HOLD BC")
    macros = value(sections["DESIGN"], "macros", "DESIGN")
    violations = value(sections["WORST PER UNIT WC"], "violating_endpoints", "WORST PER UNIT WC")

    rows = [
        ("Cells (Yosys, after mapping)", cells[-1]),
        ("RAM macros", f"{macros:.0f}"),
        ("Area (um^2)", f"{float(area[-1]):.1f}"),
        ("Worst setup slack, WC (ps)", f"{setup:.1f}"),
        ("Total negative slack, WC (ps)", f"{tns:.1f}"),
        ("Failing endpoints, WC", f"{violations:.0f}"),
        ("Worst hold slack, BC (ps)", f"{hold:.1f}"),
    ]
    for label, figure in rows:
        print(f"{label:32} {figure:>14}")
    print("setup at 3,125 ps: " + ("met" if setup >= 0 else "NOT met"))

    print("\nWorst paths at WC (slack ps, cell levels, start -> end)")
    for line in sections["WORST PATHS WC"][1:11]:
        print(line)
    print("\nWorst paths at WC between registers and macros")
    for line in sections["WORST INTERNAL PATHS WC"][1:11]:
        print(line)


if __name__ == "__main__":
    main()
