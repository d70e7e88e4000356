#!/usr/bin/env python3
"""Drop or take module definitions of a synthesized netlist, for equivalence jobs by module."""
import re
import sys


def fail(message):
    print(f"FAIL netlist modules: {message}")
    sys.exit(1)


def split_modules(text):
    """Yields (name, text) for each module and (None, text) for what lies between."""
    position = 0
    for match in re.finditer(r"^module\s+(\\\S+|[\w$]+)\s*[(;#].*?^endmodule\b[^\n]*\n?",
                             text, re.M | re.S):
        yield None, text[position:match.start()]
        yield match.group(1), match.group(0)
        position = match.end()
    yield None, text[position:]


def main():
    if len(sys.argv) < 4 or sys.argv[1] not in ("drop", "take"):
        fail("usage: netlist_modules.py drop|take NETLIST OUTPUT [MODULE..]")
    action, source, target = sys.argv[1:4]
    names = set(sys.argv[4:])
    with open(source) as handle:
        parts = list(split_modules(handle.read()))
    found = {name for name, _ in parts if name in names}
    if found != names:
        fail(f"{source} defines no module {' '.join(sorted(names - found))}")
    if action == "drop":
        kept = [text for name, text in parts if name not in names]
    else:
        kept = [text for name, text in parts if name in names]
    with open(target, "w") as handle:
        handle.write("".join(kept))


if __name__ == "__main__":
    main()
