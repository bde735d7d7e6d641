#!/usr/bin/env python3

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0

# Verilator 5.052 files the arms of if and else-if chains under its line type and those of a lone if under
# its branch type. Both are read by their arm name here.
BLOCKS = {"block", "case"}
IF_ARMS = {"if", "elsif", "else"}
BRANCH_ARMS = IF_ARMS | {"case", "cond_then", "cond_else"}


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--design", required=True, help="file list of the shipped build")
    parser.add_argument("--arms", required=True, help="folder of the bound cover points of ?: arms")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True, help="document that lists the cover points")
    parser.add_argument("--merged", required=True, help="merged data written here")
    parser.add_argument("--annotate", help="annotated sources written here")
    parser.add_argument("--known", default="", help="misses listed in the known issues: MODULE.POINT, MODULE:lines")
    parser.add_argument("data", nargs="+", help="coverage data of every test run")
    return parser.parse_args()


def design_files(file_list):
    files = []
    with open(file_list) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(("+", "-", "//")):
                files.append(os.path.normpath(line))
    return files


def read_points(path):
    """Yields (keys, count) for every point of a coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: line not understood")
            keys = {}
            for field in match.group(1).split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    keys[name] = value
            yield keys, int(match.group(2))


def span_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def code_of(line):
    return re.sub(r'"[^"]*"', "", line.split("//")[0])


def squeeze(text):
    return " ".join(text.split())


# EXCLUSIONS
# Tab-separated: file pattern, text of the line, points, claim and reason. The text is compared with blanks
# squeezed. The text `ifndef SYNTHESIS takes every line up to its `endif, and function NAME takes the body of
# that function. Points are line, branch, all or one arm (if, elsif, else, case, cond_then, cond_else), or cond
# for a ?: that Verilator leaves without a counter. A claim of unreachable fails the report if such a point is
# hit. The claims bound (arms counted in dv/coverage/arms), constant and outside (not design logic) are
# reasons.
class Exclusion:
    def __init__(self, number, fields):
        self.number = number
        self.file, self.text, self.points, self.claim, self.reason = fields
        self.lines = defaultdict(set)
        self.used = 0


def read_exclusions(path, files, errors):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 5 or not fields[4].strip():
                errors.append(f"{path}:{number}: needs file, text, points, claim and reason")
                continue
            exclusion = Exclusion(number, fields)
            if exclusion.points not in {"line", "branch", "all", "cond"} | BRANCH_ARMS:
                errors.append(f"{path}:{number}: unknown points {exclusion.points}")
            if exclusion.claim not in {"unreachable", "outside", "bound", "constant"}:
                errors.append(f"{path}:{number}: unknown claim {exclusion.claim}")
            matched = [name for name in files if fnmatch.fnmatch(name, exclusion.file)]
            for name in matched:
                with open(name) as source:
                    text = source.read().splitlines()
                if exclusion.text == "`ifndef SYNTHESIS":
                    mark_regions(exclusion, name, text)
                elif exclusion.text.startswith("function "):
                    mark_function(exclusion, name, text, exclusion.text.split()[1])
                else:
                    for index, source_line in enumerate(text, 1):
                        if squeeze(source_line) == squeeze(exclusion.text):
                            exclusion.lines[name].add(index)
            if not exclusion.lines:
                errors.append(f"{path}:{number}: text not found in {exclusion.file}")
            exclusions.append(exclusion)
    return exclusions


def mark_regions(exclusion, name, text):
    depth = 0
    for index, source_line in enumerate(text, 1):
        word = source_line.strip().split()[:1]
        if depth == 0:
            if word == ["`ifndef"] and source_line.split()[1:2] == ["SYNTHESIS"]:
                depth = 1
        elif word and word[0] in ("`ifdef", "`ifndef"):
            depth += 1
        elif word == ["`endif"]:
            depth -= 1
        if depth:
            exclusion.lines[name].add(index)


def mark_function(exclusion, name, text, function):
    inside = False
    for index, source_line in enumerate(text, 1):
        if re.match(rf"\s*function\b.*\b{re.escape(function)}\s*\(", source_line):
            inside = True
        if inside:
            exclusion.lines[name].add(index)
            if source_line.strip().startswith("endfunction"):
                inside = False


def excluded_by(exclusions, point):
    for exclusion in exclusions:
        if point["l"] not in exclusion.lines.get(point["f"], ()):
            continue
        if exclusion.points == "all" or exclusion.points == point["arm"] or exclusion.points in point["kinds"]:
            return exclusion
    return None


# COVER POINTS OF THE TEST PLAN
# Rows of the list table under the heading Cover points: module, then the point's name.
def listed_points(path, errors):
    with open(path) as handle:
        text = handle.read().splitlines()
    points = set()
    inside = False
    module = None
    for index, line in enumerate(text):
        if index + 1 < len(text) and re.fullmatch(r"[-~=^]{3,}", text[index + 1]):
            inside = line.strip() == "Cover points"
            continue
        if not inside:
            continue
        row = re.match(r"^\s+\* - ``(\w+)``\s*$", line)
        if row:
            module = row.group(1)
            continue
        name = re.match(r"^\s+- ``(\w+)``\s*$", line)
        if name and module:
            points.add((module, name.group(1)))
            module = None
    if not points:
        errors.append(f"{path}: no cover points listed under the heading Cover points")
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else None


def figure(hit, total):
    value = percent(hit, total)
    return "none" if value is None else f"{value:5.1f}% ({hit}/{total})"


def main():
    args = parse_args()
    errors = []
    misses = []

    # DATA OF EVERY RUN
    present = []
    for path in args.data:
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            errors.append(f"coverage data missing: {path}")
        else:
            present.append(path)
    if not present:
        print("\n".join(errors))
        print("coverage FAILED: no data")
        return 1
    os.makedirs(os.path.dirname(os.path.abspath(args.merged)), exist_ok=True)
    merge = subprocess.run(["verilator_coverage", "--write", args.merged] + present, capture_output=True, text=True)
    if merge.returncode != 0:
        print(merge.stdout + merge.stderr)
        print("coverage FAILED: verilator_coverage could not merge the data")
        return 1
    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate", args.annotate, "--annotate-points", args.merged],
                       capture_output=True, text=True, check=False)

    # POINTS OF THE DESIGN
    # A source location is one point, whatever the instance, parameter set or test that counted it.
    files = design_files(args.design)
    modules = {name: os.path.splitext(os.path.basename(name))[0] for name in files}
    # The cover points of a bound ag_cov_NAME count ?: arms of module ag_NAME.
    points = {}
    arms = defaultdict(int)
    arms_dir = os.path.normpath(args.arms)
    try:
        for keys, count in read_points(args.merged):
            name = os.path.normpath(keys.get("f", ""))
            if os.path.dirname(name) == arms_dir and keys["t"] == "user":
                module = "ag_" + os.path.splitext(os.path.basename(name))[0][len("ag_cov_"):]
                arms[(module, keys.get("o", ""))] += count
                continue
            if name not in modules:
                continue
            where = (name, int(keys["l"]), keys.get("n", ""), keys["t"], keys.get("o", ""))
            if where not in points:
                points[where] = {"f": name, "l": int(keys["l"]), "type": keys["t"], "arm": keys.get("o", ""),
                                 "spans": "S" in keys, "lines": span_lines(keys.get("S", keys["l"])), "count": 0}
            points[where]["count"] += count
    except ValueError as error:
        print(error)
        print("coverage FAILED: data not understood")
        return 1

    exclusions = read_exclusions(args.exclusions, files, errors)

    # A block of statements is a line point: a process or function body, a case item, or an if arm that holds
    # statements. Every arm of an if, case or ?: is a branch point, the empty arm of an if without an else
    # included.
    line_hit = defaultdict(int)
    line_total = defaultdict(int)
    branch_hit = defaultdict(int)
    branch_total = defaultdict(int)
    excluded = defaultdict(int)
    covers = {}
    for point in points.values():
        module = modules[point["f"]]
        if point["type"] == "user":
            covers[(module, point["arm"])] = covers.get((module, point["arm"]), 0) + point["count"]
            continue
        kinds = set()
        if point["arm"] in BLOCKS or (point["arm"] in IF_ARMS and point["spans"]):
            kinds.add("line")
        if point["arm"] in BRANCH_ARMS:
            kinds.add("branch")
        if not kinds:
            errors.append(f"{point['f']}:{point['l']}: point of type {point['type']} {point['arm']} not understood")
            continue
        point["kinds"] = kinds
        exclusion = excluded_by(exclusions, point)
        if exclusion:
            exclusion.used += 1
            excluded[module] += 1
            if exclusion.claim == "unreachable" and point["count"]:
                errors.append(f"{point['f']}:{point['l']}: {point['arm']} excluded as unreachable "
                              f"(exclusions line {exclusion.number}) but hit {point['count']} times")
            continue
        hit = 1 if point["count"] else 0
        if "line" in kinds:
            line_total[module] += 1
            line_hit[module] += hit
        if "branch" in kinds:
            branch_total[module] += 1
            branch_hit[module] += hit
    expected_arms = 0
    for path in os.listdir(arms_dir):
        if path.endswith(".sv"):
            with open(os.path.join(arms_dir, path)) as handle:
                expected_arms += len(re.findall(r"`AG_COVER\(\s*\w+", handle.read()))
    if len(arms) != expected_arms:
        errors.append(f"{len(arms)} ?: arm points in the data, {expected_arms} written in {arms_dir}")
    for (module, name), count in arms.items():
        if module not in modules.values():
            errors.append(f"?: arm point {name} of unknown module {module}")
            continue
        branch_total[module] += 1
        branch_hit[module] += 1 if count else 0
    # Every ?: of the design is counted by Verilator, counted by a bound cover point, constant, or in
    # excluded code. A cond row names the line of a ?: of one of the last three kinds.
    counted = set()
    for point in points.values():
        if point["arm"] in ("cond_then", "cond_else"):
            counted.update((point["f"], line) for line in point["lines"])
    for name in files:
        with open(name) as source:
            for index, line in enumerate(source, 1):
                if "?" not in code_of(line) or (name, index) in counted:
                    continue
                known = [exclusion for exclusion in exclusions if index in exclusion.lines.get(name, ())
                         and (exclusion.points in ("cond", "all"))]
                for exclusion in known:
                    exclusion.used += exclusion.points == "cond"
                if not known:
                    errors.append(f"{name}:{index}: ?: without a counter, a bound cover point or a reason")
    for exclusion in exclusions:
        if exclusion.lines and not exclusion.used:
            errors.append(f"exclusions line {exclusion.number}: no point excluded")

    # FIGURES
    print(f"{'module':<18} {'lines':>20} {'branches':>20} {'excluded':>9}")
    for module in sorted(set(modules.values())):
        if not line_total[module] and not branch_total[module]:
            print(f"{module:<18} {'no points':>20}")
            continue
        print(f"{module:<18} {figure(line_hit[module], line_total[module]):>20} "
              f"{figure(branch_hit[module], branch_total[module]):>20} {excluded[module]:>9}")
        for kind, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
            value = percent(hit[module], total[module])
            if value is not None and value < TARGET:
                misses.append((f"{module}:{kind}", f"{module}: {kind} {value:.1f}% under {TARGET:.0f}%"))
    whole_lines = (sum(line_hit.values()), sum(line_total.values()))
    whole_branches = (sum(branch_hit.values()), sum(branch_total.values()))
    print(f"{'design':<18} {figure(*whole_lines):>20} {figure(*whole_branches):>20} {sum(excluded.values()):>9}")
    for kind, (hit, total) in (("lines", whole_lines), ("branches", whole_branches)):
        value = percent(hit, total)
        if value is None or value < TARGET:
            errors.append(f"design: {kind} {figure(hit, total)} under {TARGET:.0f}%")

    # COVER POINTS
    listed = listed_points(args.points, errors)
    for module, name in sorted(listed - set(covers)):
        errors.append(f"cover point {module}.{name} listed but not in the data")
    for module, name in sorted(set(covers) - listed):
        errors.append(f"cover point {module}.{name} not listed in {args.points}")
    for exclusion in exclusions:
        what = "lines" if exclusion.points == "cond" else "points"
        print(f"exclusion line {exclusion.number} ({exclusion.file} {exclusion.text[:40]}): {exclusion.used} {what}")
    hit_covers = sum(1 for key in listed & set(covers) if covers[key])
    print(f"cover points: {hit_covers} of {len(listed)} listed hit")
    for module, name in sorted(listed & set(covers)):
        if not covers[(module, name)]:
            misses.append((f"{module}.{name}", f"cover point {module}.{name} never hit"))
    print(f"data of {len(present)} of {len(args.data)} runs merged into {args.merged}")

    # A miss listed in the README's known issues is printed and does not fail the target, like a known test
    # failure. A listed miss that is met again fails, so that the list is cut back.
    known = set(args.known.split())
    for key, message in misses:
        if key in known:
            print("KNOWN-MISS " + message)
        else:
            errors.append(message)
    for key in sorted(known - {key for key, _ in misses}):
        errors.append(f"{key} is listed as a known miss but is met")
    for error in errors:
        print(error)
    print("coverage FAILED" if errors else "coverage PASSED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
