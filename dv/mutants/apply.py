#!/usr/bin/env python3
import sys

# Usage: apply.py SOURCE LINE OLD NEW OUTPUT
# Writes SOURCE to OUTPUT with the line OLD replaced by NEW and prints the line number used.
# Exit 3: OLD is not in the file. Exit 4: two occurrences are equally near LINE.

GONE = 3
AMBIGUOUS = 4


def squeeze(text):
    return " ".join(text.split())


def main():
    source, line, old, new, output = sys.argv[1:6]
    line = int(line)
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().split("\n")

    # exact text first, then the same text with its spacing changed by a reformat
    found = [n for n, text in enumerate(lines, 1) if text == old]
    how = "exact"
    if not found:
        found = [n for n, text in enumerate(lines, 1) if squeeze(text) == squeeze(old)]
        how = "respaced"
    if not found:
        print(f"{source}: text of line {line} not found: {old.strip()}", file=sys.stderr)
        return GONE

    distance = min(abs(n - line) for n in found)
    nearest = [n for n in found if abs(n - line) == distance]
    if len(nearest) > 1:
        print(f"{source}: text of line {line} found at {nearest[0]} and {nearest[1]}, equally near",
              file=sys.stderr)
        return AMBIGUOUS
    target = nearest[0]

    if how == "exact":
        lines[target - 1] = new
    else:
        indent = lines[target - 1][: len(lines[target - 1]) - len(lines[target - 1].lstrip())]
        lines[target - 1] = indent + squeeze(new)
    with open(output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print(f"{target} {how} {len(found)}")
    return 0


sys.exit(main())
