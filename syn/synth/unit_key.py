#!/usr/bin/env python3
"""Print one unit's elaboration (RTLIL) in a form that does not depend on
the order of modules, wires and cells, nor on the design-wide numbering of
private names, so that an unrelated RTL edit elsewhere leaves it unchanged."""
import re
import sys

PRIVATE = re.compile(r"(?<!\S)\$\S+")
NUMBER = re.compile(r"(\d+)")


def natural(name):
    return [int(part) if part.isdigit() else part for part in NUMBER.split(name)]


def entries(lines):
    items, attributes, current = [], [], None
    for line in lines:
        if line.startswith("  attribute "):
            attributes.append(line)
        elif line.startswith("  ") and not line.startswith("   ") and line != "  end":
            current = attributes + [line]
            attributes = []
            items.append(current)
        else:
            current.append(line)
    return sorted("\n".join(item) for item in items)


def canonical(text):
    blocks, block = [], []
    for line in text.splitlines():
        if line.startswith("autoidx ") or line.startswith("#"):
            continue
        block.append(line)
        if line == "end":
            blocks.append(block)
            block = []
    result = []
    for block in blocks:
        # Private names are numbered in one sequence across the design, so
        # each module's names are renumbered in their own order
        names = sorted(set(PRIVATE.findall("\n".join(block))), key=natural)
        index = {name: "$%d" % number for number, name in enumerate(names)}
        block = [PRIVATE.sub(lambda match: index[match.group(0)], line) for line in block]
        start = next(i for i, line in enumerate(block) if line.startswith("module "))
        body = entries(block[start + 1:-1])
        result.append("\n".join(block[:start + 1] + body + ["end"]))
    return "\n".join(sorted(result)) + "\n"


sys.stdout.write(canonical(open(sys.argv[1]).read()))
