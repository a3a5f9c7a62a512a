#!/usr/bin/env python3
"""Line, branch and cover-point summary of merged Verilator coverage."""
import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict


def read_exclusions(path):
    rows = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3].strip():
                sys.exit(f"{path}:{number}: want file, lines, first line and reason separated by tabs")
            pattern, lines, anchor, reason = fields
            if lines == "all":
                span = None
            else:
                low, _, high = lines.partition("-")
                span = (int(low), int(high or low))
                # A line range goes stale when the file above it changes, so
                # its first line must still read as when the row was written
                with open(pattern) as source:
                    first = source.read().split("\n")[span[0] - 1]
                if anchor.strip() not in first:
                    sys.exit(f"{path}:{number}: line {span[0]} of {pattern} no longer reads '{anchor.strip()}'")
            rows.append({"pattern": pattern, "span": span, "where": f"{path}:{number}", "used": False})
    return rows


def excluded(rows, path, line):
    for row in rows:
        if not fnmatch.fnmatch(path, row["pattern"]):
            continue
        if row["span"] is None or row["span"][0] <= line <= row["span"][1]:
            row["used"] = True
            return True
    return False


def relative(path, root):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return path


def read_info(path, root, rows):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    keep = False
    with open(path) as f:
        for text in f:
            text = text.strip()
            if text.startswith("SF:"):
                source = relative(text[3:], root)
                keep = source.startswith("rtl/")
            elif not keep:
                continue
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                if not excluded(rows, source, int(line)):
                    lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
            elif text.startswith("BRDA:"):
                line, block, branch, count = text[5:].split(",")
                if not excluded(rows, source, int(line)):
                    key = (int(line), block, branch, len(branches[source]))
                    branches[source][key] = 0 if count == "-" else int(count)
    return lines, branches


def read_points(data_path, sources):
    declared = {}
    for source in sources:
        with open(source) as f:
            for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", f.read(), re.M):
                if name in declared:
                    sys.exit(f"cover point {name} is declared twice")
                declared[name] = source
    counts = dict.fromkeys(declared, 0)
    benches = {name: set() for name in declared}
    with open(data_path, errors="replace") as f:
        for text in f:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
            name = fields.get("o")
            if fields.get("t") == "user" and name in counts:
                counts[name] += int(match.group(2))
                if int(match.group(2)):
                    benches[name].add(fields.get("h", "").split(".")[0])
    return counts, declared, benches


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def by_source(data_path, out_path):
    # Points of every instance and parameter set of a module share one source
    # position, so the hierarchy and the page suffix are dropped and
    # verilator_coverage sums them on reading.
    with open(data_path, errors="surrogateescape") as f, \
            open(out_path, "w", errors="surrogateescape") as out:
        for text in f:
            if text.startswith("C '"):
                text = re.sub("\x01page\x02([^\x01]*?)__[^\x01]*", lambda m: "\x01page\x02" + m.group(1), text)
                text = re.sub("\x01h\x02[^']*", "", text)
            out.write(text)


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "by-source":
        by_source(sys.argv[2], sys.argv[3])
        return 0

    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--holes", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--root", default=os.getcwd())
    parser.add_argument("points", nargs="*")
    args = parser.parse_args()

    rows = read_exclusions(args.exclusions)
    lines, branches = read_info(args.info, args.root, rows)

    # per-unit table
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for source in sorted(set(lines) | set(branches)):
        sums = totals[unit_of(source)]
        sums[0] += sum(1 for count in lines[source].values() if count)
        sums[1] += len(lines[source])
        sums[2] += sum(1 for count in branches[source].values() if count)
        sums[3] += len(branches[source])
    print(f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    total = [0, 0, 0, 0]
    for unit in sorted(totals):
        sums = totals[unit]
        total = [a + b for a, b in zip(total, sums)]
        print(f"{unit:<10} {sums[0]:>7}/{sums[1]:<7} {percent(sums[0], sums[1]):6.1f} "
              f"{sums[2]:>7}/{sums[3]:<7} {percent(sums[2], sums[3]):6.1f}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':<10} {total[0]:>7}/{total[1]:<7} {line_total:6.1f} "
          f"{total[2]:>7}/{total[3]:<7} {branch_total:6.1f}")

    # holes, for the designer
    with open(args.holes, "w") as f:
        for source in sorted(lines):
            for line in sorted(lines[source]):
                if not lines[source][line]:
                    f.write(f"{source}:{line}: line never run\n")
        for source in sorted(branches):
            for key, count in sorted(branches[source].items()):
                if not count:
                    f.write(f"{source}:{key[0]}: branch {key[2]} never taken\n")

    failures = []
    if total[1] == 0:
        failures.append("no RTL line coverage in the data")
    if line_total < args.minimum:
        failures.append(f"line coverage {line_total:.1f} % is under {args.minimum:.0f} %")
    if branch_total < args.minimum:
        failures.append(f"branch coverage {branch_total:.1f} % is under {args.minimum:.0f} %")
    for row in rows:
        if not row["used"]:
            failures.append(f"{row['where']}: exclusion matches no coverage point")

    counts, declared, benches = read_points(args.data, args.points)
    missed = [name for name, count in counts.items() if not count]
    for name, count in counts.items():
        print(f"{name:<32} {count:>9}  {' '.join(sorted(benches[name]))}")
    print(f"cover points: {len(counts) - len(missed)} of {len(counts)} hit")
    for name in missed:
        failures.append(f"cover point {name} in {declared[name]} never hit")
    if not counts:
        failures.append("no cover points declared")

    for failure in failures:
        print(f"coverage: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
