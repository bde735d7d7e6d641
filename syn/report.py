#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SECTIONS = ["DESIGN", "SETUP WC", "HOLD BC", "WORST PATHS WC", "WORST INTERNAL PATHS WC", "NAMED PATHS WC",
            "WORST PER UNIT WC", "CRITICAL PATH WC", "NAMED PATH DETAIL WC", "END"]
NAMED_PATHS = {
    "lane_drain_mode": "training mode into the lane receive drain",
    "apb_trained_min": "APB write data against the trained minimum",
    "pick_handshake": "pick handshake, worst path through pick_ready",
    "pick_loop": "pick handshake from ag_proto through ag_arb and ag_flit back to ag_proto",
    "kept_window": "kept-slot window from the packer through ag_flit into the stream ready",
    "m_axis_tvalid": "m_axis_tvalid_o through the due-time compare",
}
# The loop through ag_proto is gone once the pick handshake is answered from registers. The worst path through
# pick_ready is still required.
NO_PATH_ALLOWED = {"pick_loop"}
FILE_LIST = Path(__file__).resolve().parent.parent / "rtl" / "ag_top.f"
FLOP = re.compile(r"DFF|^SDF")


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


# MODULE STATISTICS
# Each module section of Yosys's stat gives the module's own cells, one line per cell type, and one line per
# submodule type. A header line has its name one blank after the area column, and an item line is indented
# further.
def module_stats(stat):
    modules = {}
    for name, lines in split_sections(stat).items():
        if name == "design hierarchy":
            continue
        name = name.lstrip("\\")
        module = {"cells": None, "area": None, "types": {}, "subs": {}}
        group = None
        for line in lines:
            match = re.fullmatch(r"\s*([0-9]+)\s+(\S+) ( *)(\S+)", line)
            if not match:
                continue
            count, area, indent, item = int(match.group(1)), match.group(2), len(match.group(3)), match.group(4)
            if indent == 0:
                group = item
                if item == "cells":
                    module["cells"] = count
                    module["area"] = 0.0 if area == "-" else float(area)
            elif group == "cells":
                module["types"][item] = count
            elif group == "submodules":
                module["subs"][item.lstrip("\\")] = count
        chip = re.search(rf"Chip area for module '\\?{re.escape(name)}': ([0-9.]+)", "\n".join(lines))
        if chip:
            module["area"] = float(chip.group(1))
        if module["cells"] is None:
            module["cells"] = 0
            module["area"] = 0.0
        if sum(module["types"].values()) != module["cells"]:
            fail(f"synth_stat.txt: cell types of {name} do not add up to its cell count")
        modules[name] = module
    return modules


def rollup(modules, name, memo):
    if name in memo:
        return memo[name]
    module = modules[name]
    total = {
        "cells": module["cells"],
        "area": module["area"],
        "flops": sum(n for cell, n in module["types"].items() if FLOP.search(cell)),
        "macros": sum(n for cell, n in module["types"].items() if cell.startswith("fake")),
    }
    for sub, count in module["subs"].items():
        if sub not in modules:
            fail(f"synth_stat.txt: submodule {sub} of {name} has no section")
        child = rollup(modules, sub, memo)
        for key in total:
            total[key] += count * child[key]
    memo[name] = total
    return total


def instance_counts(modules, top):
    counts = {top: 1}
    order = [top]
    for name in order:
        for sub, count in modules[name]["subs"].items():
            if sub not in counts:
                order.append(sub)
                counts[sub] = 0
            counts[sub] += counts[name] * count
    return counts


def rtl_modules():
    names = []
    for entry in read(FILE_LIST).splitlines():
        if entry.endswith(".sv"):
            source = read(FILE_LIST.parent.parent / entry)
            names += re.findall(r"^module\s+(\w+)", source, re.MULTILINE)
    return names


def module_table(stat, design):
    modules = module_stats(stat)
    if design not in modules:
        fail(f"synth_stat.txt has no section for {design}")
    memo = {}
    counts = instance_counts(modules, design)
    rows = []
    for base in rtl_modules():
        # Yosys names each kept instance's module after its RTL module and instance path (ag_lane_rx$ag_top...).
        names = [name for name in counts if name == base or name.startswith(base + "$")]
        if not names:
            fail(f"module {base} of {FILE_LIST.name} has no section in synth_stat.txt")
        row = {"module": base, "instances": sum(counts[name] for name in names),
               "own": sum(counts[name] * modules[name]["cells"] for name in names)}
        for key in ("cells", "area", "flops", "macros"):
            row[key] = sum(counts[name] * rollup(modules, name, memo)[key] for name in names)
        rows.append(row)
    return rows, rollup(modules, design, memo)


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
    rows, whole = module_table(stat, design)
    if whole["cells"] != int(cells[-1]):
        fail(f"module cells add up to {whole['cells']}, the design total is {cells[-1]}")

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

    print("Cells and area per module, every instance and its submodules included")
    print(f"{'module':20} {'inst':>5} {'own cells':>10} {'cells':>9} {'area um^2':>11} {'flops':>8} {'macros':>6}")
    for row in rows:
        print(f"{row['module']:20} {row['instances']:5d} {row['own']:10d} {row['cells']:9d} {row['area']:11.1f} "
              f"{row['flops']:8d} {row['macros']:6d}")
    print()

    summary = [
        ("Cells (Yosys, after mapping)", cells[-1]),
        ("Flops", f"{whole['flops']}"),
        ("RAM macros", f"{macros:.0f}"),
        ("Area (um^2)", f"{float(area[-1]):.1f}"),
        ("Worst setup slack, WC (ps)", f"{setup:.1f}"),
        ("Total negative slack, WC (ps)", f"{tns:.1f}"),
        ("Failing endpoints, WC", f"{violations:.0f}"),
        ("Worst hold slack, BC (ps)", f"{hold:.1f}"),
    ]
    for label, figure in summary:
        print(f"{label:32} {figure:>14}")
    print("setup at 3,125 ps: " + ("met" if setup >= 0 else "NOT met"))
    print("hold at 3,125 ps: " + ("met" if hold >= 0 else "NOT met"))

    print("\nNamed paths at WC (slack ps, cell levels, start -> end)")
    named = {line.split()[0]: line.split(None, 1)[1] for line in sections["NAMED PATHS WC"]}
    for label, title in NAMED_PATHS.items():
        if label not in named:
            fail(f"ag_timing.rpt has no line for {label}")
        if named[label] == "none" and label in NO_PATH_ALLOWED:
            print(f"{title}:\nno combinational path")
            continue
        if named[label] == "none":
            fail(f"no timing path found for {label} ({title})")
        print(f"{title}:\n{named[label]}")

    print("\nWorst paths at WC (slack ps, cell levels, start -> end)")
    for line in sections["WORST PATHS WC"][1:11]:
        print(line)
    print("\nWorst paths at WC between registers and macros")
    for line in sections["WORST INTERNAL PATHS WC"][1:11]:
        print(line)

    if setup < 0 or hold < 0:
        fail("timing not met at 3,125 ps")


if __name__ == "__main__":
    main()
