#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SECTIONS = ["STAGE", "DESIGN", "ROUTING", "SETUP WC", "HOLD WC", "SETUP BC", "HOLD BC", "RESET WC", "RESET BC",
            "PICK HANDSHAKE WC", "WORST PATHS WC", "WORST HOLD BC", "CRITICAL PATH WC", "END"]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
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


def value(sections, section, key):
    for line in sections[section]:
        fields = line.split()
        if len(fields) == 2 and fields[0] == key:
            try:
                return float(fields[1])
            except ValueError:
                raise ReportError(f"unparsed value in {section}: {line}")
    raise ReportError(f"no {key} in {section}")


def route_drc(log):
    # The router prints the count after each of its iterations, and the last one stands.
    counts = re.findall(r"Number of violations = ([0-9]+)", log)
    if not counts:
        raise ReportError("5_2_route.log has no violation count")
    return int(counts[-1])


def reset_checks(sections):
    # A cut without asynchronous pins has no recovery or removal check to report.
    figures = {}
    for corner, check in (("WC", "recovery"), ("BC", "removal")):
        pins = value(sections, f"RESET {corner}", "async_pins")
        line = next((line for line in sections[f"RESET {corner}"] if line.startswith(f"worst_{check} ")), None)
        if line is None:
            raise ReportError(f"no worst_{check} in RESET {corner}")
        word = line.split()[1]
        if pins == 0:
            figures[check] = None
        elif word in ("none", "unconstrained"):
            raise ReportError(f"{pins:.0f} asynchronous pins but no {check} check at {corner}")
        else:
            figures[check] = float(word)
    return figures


def read_cut(work, cut):
    if (work / cut / "failed").exists():
        raise ReportError("flow stopped, see flow.log")
    reports = work / cut / "reports" / "asap7" / cut / "base"
    logs = work / cut / "logs" / "asap7" / cut / "base"

    stat = read(reports / "synth_stat.txt")
    synth_cells = re.findall(r"^\s+([0-9]+)\s+\S+\s+cells$", stat, re.MULTILINE)
    if not synth_cells:
        raise ReportError("synth_stat.txt has no cell count")

    sections = split_sections(read(reports / "ag_layout.rpt"))
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"ag_layout.rpt has no section {name}")
    for name in SECTIONS[:-1]:
        if not sections[name]:
            raise ReportError(f"ag_layout.rpt section {name} is empty")

    stage = sections["STAGE"][0].split()
    if len(stage) != 2 or stage[0] != "stage":
        raise ReportError(f"unparsed line in STAGE: {sections['STAGE'][0]}")
    if stage[1] != "final":
        # A stopped run still prints its figures, and fails.
        return read_stopped(sections, stage[1], int(synth_cells[-1]))

    figures = {
        "stage": "final",
        "synth_cells": int(synth_cells[-1]),
        "cells": value(sections, "DESIGN", "cells"),
        "macros": value(sections, "DESIGN", "macros"),
        "area": value(sections, "DESIGN", "area"),
        "unrouted": value(sections, "ROUTING", "unrouted_nets"),
        "drc": route_drc(read(logs / "5_2_route.log")),
    }
    for corner in ("WC", "BC"):
        figures[f"setup {corner}"] = value(sections, f"SETUP {corner}", "worst_slack")
        figures[f"hold {corner}"] = value(sections, f"HOLD {corner}", "worst_slack")

    figures.update(reset_checks(sections))

    chain = []
    for line in sections["PICK HANDSHAKE WC"]:
        fields = line.split()
        if fields == ["ports", "none"]:
            continue
        if len(fields) < 6 or fields[0] != "port":
            raise ReportError(f"unparsed line in PICK HANDSHAKE WC: {line}")
        chain.append((fields[1], fields[2], float(fields[3]), int(fields[4]), " ".join(fields[5:])))
    figures["chain"] = chain
    figures["worst"] = sections["WORST PATHS WC"][1:6]
    return figures


def read_stopped(sections, stage, synth_cells):
    figures = {"stage": stage, "synth_cells": synth_cells, "unrouted": None, "drc": None, "chain": []}
    figures.update(reset_checks(sections))
    for key, section, name in (("cells", "DESIGN", "cells"), ("macros", "DESIGN", "macros"),
                               ("area", "DESIGN", "area")):
        figures[key] = value(sections, section, name)
    for corner in ("WC", "BC"):
        figures[f"setup {corner}"] = value(sections, f"SETUP {corner}", "worst_slack")
        figures[f"hold {corner}"] = value(sections, f"HOLD {corner}", "worst_slack")
    figures["worst"] = sections["WORST PATHS WC"][1:6]
    return figures


def misses(figures):
    found = []
    if figures["stage"] != "final":
        found.append(f"layout stopped after {figures['stage']}, figures from that step")
        return found
    if figures["unrouted"] != 0:
        found.append(f"{figures['unrouted']:.0f} unrouted nets")
    if figures["drc"] != 0:
        found.append(f"{figures['drc']} router DRC violations")
    for key in ("setup WC", "hold WC", "setup BC", "hold BC", "recovery", "removal"):
        if figures[key] is not None and figures[key] < 0:
            found.append(f"{key} slack {figures[key]:.1f} ps")
    return found


def main():
    if len(sys.argv) < 3:
        print("usage: report.py WORK CUT...", file=sys.stderr)
        sys.exit(2)
    work = Path(sys.argv[1])
    cuts = sys.argv[2:]

    results = {}
    failed = []
    for cut in cuts:
        try:
            results[cut] = read_cut(work, cut)
        except ReportError as error:
            failed.append(f"{cut}: {error}")

    print(f"{'cut':18} {'stage':6} {'cells':>7} {'macros':>6} {'area um2':>9} {'setup WC':>9} {'hold BC':>8} "
          f"{'setup BC':>9} {'hold WC':>8} {'recov WC':>9} {'remov BC':>9} {'DRC':>4} {'unrouted':>8}")
    for cut, fig in results.items():
        extra = [f"{fig[key]:9.1f}" if fig[key] is not None else f"{'-':>9}" for key in ("recovery", "removal")]
        extra += [f"{fig[key]:4.0f}" if fig[key] is not None else f"{'-':>4}" for key in ("drc",)]
        extra += [f"{fig[key]:8.0f}" if fig[key] is not None else f"{'-':>8}" for key in ("unrouted",)]
        print(f"{cut:18} {fig['stage']:6} {fig['cells']:7.0f} {fig['macros']:6.0f} {fig['area']:9.1f} "
              f"{fig['setup WC']:9.1f} {fig['hold BC']:8.1f} {fig['setup BC']:9.1f} {fig['hold WC']:8.1f} "
              + " ".join(extra))

    for cut, fig in results.items():
        if fig["chain"]:
            print(f"\n{cut}: pick handshake ports at WC (slack ps, levels, start -> end)")
            for pattern, point, slack, levels, path in fig["chain"]:
                print(f"  {pattern:16} point {point}  {slack:8.1f} {levels:4d}  {path}")

    for cut, fig in results.items():
        found = misses(fig)
        if found:
            failed.append(f"{cut}: " + ", ".join(found))
            print(f"\n{cut}: worst paths at WC (slack ps, levels, start -> end)")
            for line in fig["worst"]:
                print(f"  {line.strip()}")

    if failed:
        print("\nlayout not met:", file=sys.stderr)
        for line in failed:
            print(f"  {line}", file=sys.stderr)
        sys.exit(1)
    print("\nevery cut routed with no DRC violation and no negative slack at WC and BC")


if __name__ == "__main__":
    main()
