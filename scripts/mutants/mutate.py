#!/usr/bin/env python3
"""Replaces one line of a file by a mutant's new text."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")


def same(text):
    """Compares with spaces collapsed, as edits realign columns."""
    return text.split() == old.split()


# FIND THE LINE
# Edits since the draw move lines. The old text is then searched for, and
# only a single occurrence is taken, since two would leave the fault's place
# in doubt.
if number > len(lines) or not same(lines[number - 1]):
    found = [index + 1 for index, text in enumerate(lines) if same(text)]
    if len(found) != 1:
        where = "lines " + " ".join(map(str, found)) if found else "no line"
        sys.exit(f"{path}:{number} no longer reads the old text, found at {where}: {old}")
    print(f"relocated from line {number} to {found[0]}")
    number = found[0]

# MUTATE
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
