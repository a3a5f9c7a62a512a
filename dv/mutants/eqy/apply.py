#!/usr/bin/env python3
"""Write the file of one planted-bug row, with the faulty line in, under another root."""
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "tools"))
import mutants  # noqa: E402


def main():
    ident, out_root = sys.argv[1], sys.argv[2]
    rows = [row for row in mutants.read_table() if row[0] == ident]
    if len(rows) != 1:
        sys.exit(f"{ident}: not in the table")
    _, _, _, path, number, old, new, _ = rows[0]
    lines = open(os.path.join(mutants.ROOT, path)).read().split("\n")

    # Same rule as the mutant run: the drawn line, or the one line with its text
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            sys.exit(f"{ident}: line gone")
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new

    target = os.path.join(out_root, path)
    os.makedirs(os.path.dirname(target), exist_ok=True)
    open(target, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
