#!/usr/bin/env python3
"""Draw and run the planted-bug table (deliberate test bugs) of dv/mutants/mutants.tsv."""
import argparse
import glob
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\n"

# Share of each unit: (control lines, datapath lines)
SHARES = {
    "common": (0, 2), "axi": (2, 1), "csr": (1, 1), "seq": (2, 1),
    "route": (1, 0), "ingest": (2, 1), "ct": (2, 1), "out": (1, 1),
    "fft": (1, 2), "phgen": (1, 2), "spmul": (1, 1), "rcmc": (1, 1),
    "dce": (0, 1),
}

# Test that each unit's rows run against
TESTS = {unit: f"test-{unit}" for unit in SHARES}
TESTS["route"] = "test-route"

# Testbench builds of each unit test, each with its own build-<name> and
# test-<name> target. The first one that elaborates a row's line runs it.
VARIANTS = {unit: [unit] for unit in SHARES}
VARIANTS["common"] = ["common-fp", "common-queue", "common-ram", "common-ram_asap7"]
for unit in ("ct", "dce", "ingest", "phgen", "route", "seq", "spmul"):
    VARIANTS[unit] = [f"{unit}-rd", f"{unit}-cs"]

# A line compiled into both builds runs in the RD build, except the rows drawn
# from the lines that the CS work added to older files
SHARED_CS = {"M41", "M42", "M43", "M44", "M45", "M46", "M47", "M48"}

# Flags of the elaboration that finds the builds a line is compiled into
ELAB_FLAGS = "--json-only --timing --assert -Wno-fatal -Wno-lint -Wno-style"

# A test run longer than this is stopped and reported, never counted as killed
RUN_LIMIT = 1200

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<![<=!>])<(?![<=])", "<="), (r"(?<![-=>])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"), (r"(?<![-:])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"!(?!=)", ""),
    (r"(?<![&])&(?![&])", "|"), (r"(?<![|])\|(?![|])", "&"),
]

CONTROL = re.compile(
    r"\b(if|case|state|valid|ready|busy|last|eop|start|stop|count|done|full|"
    r"empty|pending|hold|enable|credit|outstanding|grant|select)\w*", re.I)


def unit_files(unit):
    listing = os.path.join(ROOT, "rtl", unit, "files.f")
    if not os.path.exists(listing):
        return []
    files = []
    for entry in open(listing).read().split():
        if entry.endswith(".sv") and not entry.endswith("_chk.sv"):
            files.append(entry)
    return files


def candidates(unit, only=None):
    rows = []
    for path in unit_files(unit):
        if only is not None and path not in only:
            continue
        in_comment = False
        for number, text in enumerate(open(os.path.join(ROOT, path)), 1):
            code = text.split("//")[0]
            if "/*" in code:
                in_comment = True
            if in_comment:
                in_comment = "*/" not in code
                continue
            stripped = code.strip()
            if not stripped or re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|assert|assume|cover|\.\w+\()", stripped):
                continue
            if not re.search(r"(<=|=|if\s*\(|case\s*\()", stripped):
                continue
            if any(re.search(pattern, stripped) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(stripped) else "data"
                rows.append((path, number, text.rstrip("\n"), kind))
    return rows


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + sep + comment
    return None


def shuf(items, count):
    if not items:
        return []
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    picked = subprocess.run(["shuf", "-n", str(count)], input=listing, text=True,
                            capture_output=True, check=True).stdout.split()
    return [items[int(index)] for index in picked]


def read_table():
    if not os.path.exists(TABLE):
        return []
    lines = open(TABLE).read().splitlines()[1:]
    return [line.split("\t") for line in lines if line.strip()]


def next_ident(rows):
    # Rows that left the table keep their ids, so count on from the highest
    return max((int(row[0][1:]) for row in rows), default=0) + 1


def write_table(rows):
    with open(TABLE, "w") as table:
        table.write(HEADER)
        for row in rows:
            table.write("\t".join(row) + "\n")


def draw_pair(rows, unit, pool, where):
    """Add one control and one data row drawn from the pool, then write the table."""
    next_id = next_ident(rows)
    for kind in ("control", "data"):
        chosen = shuf([row for row in pool if row[3] == kind], 1)
        if not chosen:
            sys.exit(f"{unit}: no {kind} line {where}")
        for path, number, text, _ in chosen:
            rows.append([f"M{next_id:02d}", unit, kind, path, str(number),
                         text.strip(), mutate(text).strip(), TESTS[unit]])
            next_id += 1
    write_table(rows)


def draw(units):
    rows = read_table()
    drawn_units = {row[1] for row in rows}
    next_id = next_ident(rows)
    for unit in units:
        if unit in drawn_units:
            sys.exit(f"{unit}: rows already drawn")
        pool = candidates(unit)
        if not pool:
            sys.exit(f"{unit}: no RTL to draw from")
        for kind, count in zip(("control", "data"), SHARES[unit]):
            chosen = shuf([row for row in pool if row[3] == kind], count)
            if len(chosen) < count:
                sys.exit(f"{unit}: only {len(chosen)} {kind} lines")
            for path, number, text, _ in chosen:
                rows.append([f"M{next_id:02d}", unit, kind, path, str(number),
                             text.strip(), mutate(text).strip(), TESTS[unit]])
                next_id += 1
    write_table(rows)


def extend(unit, files):
    """Later draw for new RTL of a unit: one control and one data line from its new files."""
    rows = read_table()
    named = {row[3] for row in rows}
    reused = [path for path in files if path in named]
    if reused:
        sys.exit(f"{unit}: rows already drawn from {' '.join(reused)}")
    pool = candidates(unit, set(files))
    draw_pair(rows, unit, pool, "in the new files")


def gained_lines(path, base):
    """Line numbers of a file that were added or changed since the base commit."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "--unified=0", base, "--", path],
                          text=True, capture_output=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def since(unit, base):
    """Later draw for the lines a unit gained after a commit, new files included: one control and one data line."""
    rows = read_table()
    gained = {path: gained_lines(path, base) for path in unit_files(unit)}
    pool = [row for row in candidates(unit) if row[1] in gained[row[0]]]

    # A line that moved keeps the row it had at the base commit. Any other row
    # on the gained lines comes from an earlier draw over the same base.
    old_table = subprocess.run(["git", "-C", ROOT, "show", f"{base}:dv/mutants/mutants.tsv"],
                               text=True, capture_output=True).stdout
    old_ids = {line.split("\t")[0] for line in old_table.splitlines()[1:] if line.strip()}
    drawn = {(row[3], row[5]) for row in rows if row[0] not in old_ids}
    moved = {(row[3], row[5]) for row in rows if row[0] in old_ids}
    if any((path, text.strip()) in drawn for path, _, text, _ in pool):
        sys.exit(f"{unit}: rows already drawn from the lines added since {base}")
    pool = [row for row in pool if (row[0], row[2].strip()) not in moved]

    draw_pair(rows, unit, pool, f"added since {base}")


def tree_key(copy):
    """Digest of the sources and make files of a copy, which decide what a build elaborates."""
    digest = hashlib.sha256()
    paths = [os.path.join(copy, "Makefile")]
    for top in ("rtl", "dv", "tools"):
        paths += sorted(glob.glob(os.path.join(copy, top, "**", "*"), recursive=True))
    for path in paths:
        if os.path.isfile(path):
            digest.update(os.path.relpath(path, copy).encode() + b"\0")
            digest.update(open(path, "rb").read())
    return digest.hexdigest()


def elaborated_files(copy, variant):
    """Lines of every file that the named testbench build elaborates, generate branches resolved."""
    # Every row of a unit elaborates the same unchanged tree, so the result is
    # kept under the digest of that tree's content
    cache = os.path.join(os.path.dirname(copy), "elab", f"{variant}-{tree_key(copy)}.json")
    if os.path.exists(cache):
        return {name: set(lines) for name, lines in json.load(open(cache)).items()}

    elab_dir = os.path.join(copy, "elab", variant)
    settings = [f"BUILD_DIR={elab_dir}", f"VFLAGS_SIM={ELAB_FLAGS}", "COVERAGE=0"]
    with open(os.path.join(copy, "elab.log"), "a") as out:
        elaboration = subprocess.run(["make", "-C", copy, "build-" + variant] + settings,
                                     stdout=out, stderr=out)
    if elaboration.returncode != 0:
        return None
    found = {}
    top = os.path.realpath(copy)
    for meta_path in glob.glob(os.path.join(elab_dir, "**", "*.tree.meta.json"), recursive=True):
        files = json.load(open(meta_path))["files"]
        names = {code: os.path.relpath(os.path.realpath(entry["realpath"]), top)
                 for code, entry in files.items() if entry["realpath"].startswith("/")}
        tree = open(meta_path.replace(".tree.meta.json", ".tree.json")).read()
        for match in re.finditer(r'"loc":"(\w+),(\d+):', tree):
            if match.group(1) in names:
                found.setdefault(names[match.group(1)], set()).add(int(match.group(2)))
    os.makedirs(os.path.dirname(cache), exist_ok=True)
    with open(cache + ".tmp", "w") as out:
        json.dump({name: sorted(lines) for name, lines in found.items()}, out)
    os.replace(cache + ".tmp", cache)
    return found


def elaborated_lines(copy, variant, path):
    """Lines of one file that the named testbench build elaborates."""
    files = elaborated_files(copy, variant)
    if files is None:
        return None
    return files.get(os.path.normpath(path), set())


def pick_variant(copy, ident, unit, path, number):
    """Testbench build for a row: the one its line is compiled into, or the shared choice."""
    variants = VARIANTS[unit]
    if len(variants) == 1:
        return variants[0], "only build"
    found = []
    for variant in variants:
        lines = elaborated_lines(copy, variant, path)
        if lines is None:
            return None, f"{variant} does not elaborate unchanged"
        if number in lines:
            found.append(variant)
    if len(found) == 1:
        return found[0], "only build with the line"
    why = "line in both builds"
    if not found:
        found = variants
        why = "line elaborated in neither build"
    build = "-cs" if ident in SHARED_CS else "-rd"
    preferred = [variant for variant in found if variant.endswith(build)]
    return (preferred or found)[0], why


def kill_reason(log_path):
    text = open(log_path, errors="replace").read()
    if "stopped at the first failed check" in text:
        return "failed check"
    if "watchdog expired" in text:
        return "cycle watchdog"
    if "%Fatal" in text:
        return "testbench fatal"
    if re.search(r"%Error: \S+: Assertion failed", text):
        return "assertion"
    return "nonzero exit"


def run_one(row, workdir, jobs):
    ident, unit, _, path, number, old, new, test = row
    copy = os.path.join(workdir, ident)
    shutil.rmtree(copy, ignore_errors=True)
    skip = {"build", ".git", os.path.basename(os.path.normpath(workdir))}
    shutil.copytree(ROOT, copy, ignore=lambda _, names: [name for name in names if name in skip])
    target = os.path.join(copy, path)
    lines = open(target).read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # The line may have moved since the draw; it is gone only if its text is
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]

    # The build is chosen on the unchanged copy, then the line is replaced
    variant, why = pick_variant(copy, ident, unit, path, index + 1)
    if variant is None:
        return f"not run, {why}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    open(target, "w").write("\n".join(lines))

    # The build and the run are separate steps, so a mutant that does not
    # compile is never counted as killed. Coverage stays off in the copies,
    # and the model is compiled in fixed groups, so that ccache can reuse the
    # groups the fault leaves unchanged.
    settings = [f"BUILD_DIR={copy}/build", f"JOBS={jobs}", "COVERAGE=0", "STOP_ON_FAIL=1",
                "UNIT_REUSE=1"]
    where = f"{variant} ({why})"
    log_path = os.path.join(copy, "mutant.log")
    with open(log_path, "w") as out:
        start = time.monotonic()
        build = subprocess.run(["make", "-C", copy, "build-" + variant] + settings,
                               stdout=out, stderr=out)
        built = time.monotonic()
        if build.returncode != 0:
            return f"does not build, not a kill; {where}; build {built - start:.0f} s"
        # The run gets its own process group, so a time-out stops the simulation too
        test_run = subprocess.Popen(["make", "-C", copy, "test-" + variant] + settings,
                                    stdout=out, stderr=out, start_new_session=True)
        try:
            status = test_run.wait(timeout=RUN_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(test_run.pid, signal.SIGKILL)
            test_run.wait()
            status = None
        ran = time.monotonic()
    timing = f"build {built - start:.0f} s, run {ran - built:.0f} s"
    if status is None:
        return f"wall-clock time-out after {RUN_LIMIT} s, not a kill; {where}; {timing}"
    if status == 0:
        return f"SURVIVED; {where}; {timing}"
    return f"killed, {kill_reason(log_path)}; {where}; {timing}"


def equivalents():
    listing = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
    lines = open(listing).read().splitlines()[1:] if os.path.exists(listing) else []
    return {line.split("\t")[0]: line.split("\t")[1] for line in lines if line.strip()}


def selected(units, ids=None):
    return [row for row in read_table() if row[1] in units and (not ids or row[0] in ids)]


def verdict_path(workdir, ident):
    return os.path.join(workdir, ident + ".verdict")


def apply(ident, workdir, jobs):
    """Run one row and keep its verdict in a file for report."""
    rows = [row for row in read_table() if row[0] == ident]
    if len(rows) != 1:
        sys.exit(f"{ident}: not one row of the table")

    # Under make -n the row's own makes would only print, and it would survive
    flags = os.environ.get("MAKEFLAGS", "").split()
    if flags and not flags[0].startswith("-") and "n" in flags[0]:
        sys.exit(f"{ident}: not run under make -n")
    os.makedirs(workdir, exist_ok=True)
    verdict = run_one(rows[0], workdir, jobs)
    with open(verdict_path(workdir, ident), "w") as out:
        out.write(verdict + "\n")
    print(f"{ident}: {verdict}")
    return 0


def report(units, workdir, ids=None):
    rows = selected(units, ids)
    if not rows:
        sys.exit("no mutant rows for " + " ".join(units))
    # Survivors shown equivalent (by eqy, or waived with a reason) do not fail the run
    known = equivalents()
    survivors = 0
    for row in rows:
        ident = row[0]
        path = verdict_path(workdir, ident)
        verdict = open(path).read().strip() if os.path.exists(path) else "not run"
        outcome = verdict.split(";")[0]
        if outcome == "SURVIVED" and ident in known:
            verdict = f"survived, {known[ident]}" + verdict[len(outcome):]
        else:
            survivors += not outcome.startswith("killed")
        print(f"{ident}: {verdict}")
    print(f"mutants: {len(rows) - survivors} passed, {survivors} failed")
    return 1 if survivors else 0


def run(units, parallel, workdir, ids=None):
    rows = selected(units, ids)
    if not rows:
        sys.exit("no mutant rows for " + " ".join(units))
    with ThreadPoolExecutor(parallel) as pool:
        list(pool.map(lambda row: apply(row[0], workdir, 2), rows))
    return report(units, workdir, ids)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "extend", "since", "run", "apply", "report", "list"])
    parser.add_argument("units", nargs="+")
    parser.add_argument("--files", nargs="+", default=[])
    parser.add_argument("--base", help="commit before the new lines (since)")
    parser.add_argument("--ids", nargs="+", default=[])
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--dir", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.action == "draw":
        draw(args.units)
        return 0
    if args.action == "extend":
        if len(args.units) != 1 or not args.files:
            sys.exit("extend takes one unit and its new files")
        extend(args.units[0], args.files)
        return 0
    if args.action == "since":
        if len(args.units) != 1 or not args.base:
            sys.exit("since takes one unit and --base")
        since(args.units[0], args.base)
        return 0
    if args.action == "list":
        print(" ".join(row[0] for row in selected(args.units)))
        return 0
    if args.action == "apply":
        return apply(args.units[0], os.path.abspath(args.dir), args.jobs)
    if args.action == "report":
        return report(args.units, os.path.abspath(args.dir), args.ids)
    return run(args.units, args.parallel, os.path.abspath(args.dir), args.ids)


if __name__ == "__main__":
    sys.exit(main())
