#!/usr/bin/env python3
"""Coverage sign-off of the regression: merges the Verilator coverage data of
every run, reports line and branch coverage of the RTL per file and per block,
holds each block to the limits, and requires every cover point named in a
"Cover points" table of doc/*.rst to be hit. Usage: check_coverage.py <folder>
[--blocks top,...] [--docs doc/x.rst,...]; the options limit the check to
those blocks and to the cover points of those documents (for a bench's own
runs); without them every block and every document counts."""
import glob
import os
import re
import sys

LIMIT = 90.0  # percent of lines and of branches, per block
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
EXCLUSIONS = "tests/coverage/exclusions*.txt"
problems = []


def fail(message):
    problems.append(message)


def read_data(path, points, user):
    """Adds one SystemC::Coverage-3 file's counts into points and user."""
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().splitlines()
    if not lines or lines[0] != "# SystemC::Coverage-3":
        raise ValueError(f"{path}:1: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '\x01(.*)' (\d+)", line)
        fields = [field.split("\x02", 1) for field in match.group(1).split("\x01")] if match else []
        if not fields or any(len(field) != 2 for field in fields):
            raise ValueError(f"{path}:{number}: cannot parse {line[:80]!r}")
        key = dict(fields)
        needs = {"f", "l", "t", "h" if key.get("t") == "covergroup" else "o"}
        if not needs <= key.keys() or not key["l"].isdigit():
            raise ValueError(f"{path}:{number}: point without file, line, type or name")
        count = int(match.group(2))
        if key["t"] == "user":  # a cover property, by its label
            user[key["o"]] = user.get(key["o"], 0) + count
        elif key["t"] == "covergroup":  # a bin, as covergroup.coverpoint.bin
            user[key["h"]] = user.get(key["h"], 0) + count
        elif key["t"] in ("line", "branch", "expr"):
            # Merged over runs, builds and instances: one point per source construct.
            name = os.path.relpath(os.path.join(ROOT, key["f"]), ROOT)
            point = (name, int(key["l"]), key.get("n", ""), key["t"], key["o"])
            points[point] = points.get(point, 0) + count
        # Toggle coverage is neither built nor read: the limits are on lines and branches.


def kinds(point):
    """Verilator's --coverage-line gives each block of statements a point: type
    "line" for straight-line blocks, case arms and the arms of if/else-if
    chains, type "branch" for plain if/else and ?: arms. Every such point counts
    as a line (an arm is a block of statements too). Branches are the decision
    outcomes: every arm (all those points but straight-line blocks) and every
    --coverage-expr point, a term combination that decides a logic expression,
    which is the only point a continuous assign without ?: gets."""
    _, _, _, kind, comment = point
    if kind == "expr":
        return ("branch",)
    return ("line", "branch") if kind == "branch" or comment != "block" else ("line",)


def block_files(list_path):
    """The RTL files of a Verilator file list (relative to the root), following -f."""
    files = []
    with open(os.path.join(ROOT, list_path), encoding="utf-8") as flist:
        words = re.sub(r"//.*|#.*", "", flist.read()).split()
    while words:
        word = words.pop(0)
        if word == "-f" and words:
            files += block_files(words.pop(0))
        elif word.startswith("+incdir+"):
            continue
        elif re.fullmatch(r"[\w./-]+\.s?v", word):
            files.append(os.path.normpath(word))
            if not os.path.isfile(os.path.join(ROOT, word)):
                fail(f"{list_path}: {word} does not exist")
        else:
            raise ValueError(f"{list_path}: cannot use {word!r}")
    return files


def cover_point_names(docs=None):
    """First column of the simple table in each "Cover points" section."""
    names = {}
    paths = [os.path.join(ROOT, d) for d in docs] if docs else sorted(glob.glob(os.path.join(ROOT, "doc", "*.rst")))
    for path in paths:
        doc = os.path.relpath(path, ROOT)
        with open(path, encoding="utf-8") as text:
            lines = text.read().splitlines() + [""]
        title = r"([=\-~^\"'`#*+:.])\1+"
        heads = [i for i in range(len(lines) - 1) if lines[i].strip()
                 and re.fullmatch(title, lines[i + 1]) and len(lines[i + 1]) >= len(lines[i].rstrip())]
        for start in [i for i in heads if lines[i].strip() == "Cover points"]:
            end = min([i for i in heads if i > start] + [len(lines)])
            borders = [i for i in range(start + 2, end) if re.fullmatch(r"=+( +=+)+ *", lines[i])]
            if len(borders) < 3 or len(borders) % 3:
                fail(f"{doc}:{start + 1}: Cover points section without a simple table")
                continue
            for top in range(0, len(borders), 3):
                width = len(lines[borders[top]].split()[0])
                for row in range(borders[top + 1] + 1, borders[top + 2]):
                    name = lines[row][:width].strip()
                    if not name:
                        continue  # continuation of the row above
                    if not re.fullmatch(r"[A-Za-z_][\w.\[\]]*", name):
                        fail(f"{doc}:{row + 1}: cannot parse cover point name {name!r}")
                    elif name in names:
                        fail(f"{doc}:{row + 1}: cover point {name} also named in {names[name]}")
                    else:
                        names[name] = doc
    # A renamed or lost section must not take a block's cover points out of
    # the check: every test plan gives some.
    plans = [os.path.relpath(path, ROOT) for path in paths] if docs else \
        sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, "doc", "*test-plan.rst")))
    if not docs and os.path.join("doc", "test-plan.rst") not in plans:
        fail("doc/test-plan.rst: no test plan of the solver")
    for doc in plans:
        if doc not in names.values():
            fail(f"{doc}: no cover point read from a Cover points section")
    return names


def read_exclusions():
    """Lines "<file>:<line> <point comment> -- <reason>" exclude points; lines
    "<file> -- <reason>" declare a block file that has no point at all."""
    exclusions = []
    paths = sorted(glob.glob(os.path.join(ROOT, EXCLUSIONS)))
    if not paths:
        fail(f"{EXCLUSIONS}: no exclusion file")
    for path in paths:
        where = os.path.relpath(path, ROOT)
        with open(path, encoding="utf-8") as text:
            for number, line in enumerate(text.read().splitlines(), 1):
                if not line.strip() or line.startswith("#"):
                    continue
                match = re.fullmatch(r"(rtl/[\w./-]+)(?::(\d+) (\S.*?))? -- (\S.*)", line.strip())
                if not match:
                    fail(f"{where}:{number}: cannot parse {line!r}")
                    continue
                file, at, comment, _ = match.groups()
                exclusions.append((f"{where}:{number}", file, int(at) if at else None, comment))
    return exclusions


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cell(hit, total):
    return f" {hit:5}/{total:<5} {percent(hit, total):5.1f}%" if total else f" {'-':>18}"


def main():
    args = sys.argv[1:]
    options = {}
    while len(args) >= 3 and args[-2] in ("--blocks", "--docs"):
        options[args[-2]] = args[-1].split(",")
        args = args[:-2]
    if len(args) != 1:
        sys.exit("usage: check_coverage.py <regression folder> [--blocks top,...] [--docs doc/x.rst,...]")
    logs = os.path.join(args[0], "logs")
    # The runner numbers its runs from 001 on; past 999 the number has more digits.
    runs = sorted(p for p in glob.glob(os.path.join(logs, "*.log")) if re.match(r"\d{3,}_", os.path.basename(p)))
    if not runs:
        fail(f"{logs}: no run log")
    points, user = {}, {}
    for run in runs:
        data = run[: -len(".log")] + ".dat"
        try:
            read_data(data, points, user)
        except (OSError, ValueError, UnicodeDecodeError) as error:
            fail(f"run {os.path.basename(run)}: coverage data unreadable: {error}")
    print(f"coverage: {len(runs)} runs merged")

    try:
        exclusions = read_exclusions()
        blocks = {os.path.basename(f)[:-2]: block_files(os.path.relpath(f, ROOT))
                  for f in sorted(glob.glob(os.path.join(ROOT, "rtl", "*.f")))}
    except (OSError, ValueError) as error:
        fail(str(error))
        return
    rtl = {p: c for p, c in points.items() if p[0].startswith("rtl" + os.sep)}
    files_with_points = {p[0] for p in rtl}
    in_blocks = {f for files in blocks.values() for f in files}
    if "--blocks" in options:
        unknown = set(options["--blocks"]) - set(blocks)
        if unknown:
            fail(f"--blocks: no file list for {', '.join(sorted(unknown))}")
        blocks = {b: f for b, f in blocks.items() if b in options["--blocks"]}
        checked = {f for files in blocks.values() for f in files}
        exclusions = [e for e in exclusions if e[1] in checked]
    # Without --coverage-expr a continuous assign without ?: has no point at all.
    if not any(point[3] == "expr" for point in rtl):
        fail("no expression point in the data: the regression was built without --coverage-expr")
    for file in sorted(files_with_points - in_blocks):
        fail(f"{file}: has coverage points but is in no block's file list rtl/<top>.f")

    excluded, no_points = {}, {}
    for number, file, at, comment in exclusions:
        if at is None:
            if file in files_with_points or file not in in_blocks:
                fail(f"{number}: {file} is not a block file without points")
            no_points[file] = number
            continue
        matched = [p for p in rtl if p[0] == file and p[1] == at and p[4] == comment]
        if not matched:
            fail(f"{number}: matches no coverage point")
        for point in matched:
            if rtl[point]:
                fail(f"{number}: excluded point was hit {rtl[point]} times")
            excluded[point] = number

    totals = {}  # file -> {kind: [hit, total]}
    for point, count in rtl.items():
        if point in excluded:
            continue
        for kind in kinds(point):
            tally = totals.setdefault(point[0], {}).setdefault(kind, [0, 0])
            tally[0] += count > 0
            tally[1] += 1

    print(f"{'file':40} {'lines':>18} {'branches':>19}")
    for block, files in blocks.items():
        block_sum = {"line": [0, 0], "branch": [0, 0]}
        for file in files:
            # Verilator places no point in a package function: a file without
            # any point is declared with its reason, or it fails the check.
            if file not in files_with_points:
                if file not in no_points:
                    fail(f"{file} (block {block}): no coverage point in the data")
                print(f"{file:40}  no point{', declared in exclusions' if file in no_points else ''}")
                continue
            row = f"{file:40}"
            for kind in ("line", "branch"):
                hit, total = totals.get(file, {}).get(kind, [0, 0])
                block_sum[kind][0] += hit
                block_sum[kind][1] += total
                row += cell(hit, total)
            print(row)
        row = f"{'block ' + block:40}"
        for kind in ("line", "branch"):
            hit, total = block_sum[kind]
            row += cell(hit, total)
            if not total:
                fail(f"block {block}: no {kind} point in the data")
            elif percent(hit, total) < LIMIT:
                fail(f"block {block}: {kind} coverage {percent(hit, total):.1f}% is below {LIMIT}%")
        print(row + "\n")

    for point in sorted(p for p, c in rtl.items() if not c and p not in excluded):
        print(f"missed {point[0]}:{point[1]} {point[3]} {point[4]}")
    for point, number in sorted(excluded.items()):
        print(f"excluded {point[0]}:{point[1]} {point[4]} ({number})")

    names = cover_point_names(options.get("--docs"))
    for name, doc in names.items():
        if name not in user:
            fail(f"cover point {name} ({doc}): not in the coverage data")
        elif not user[name]:
            fail(f"cover point {name} ({doc}): never hit")
        else:
            print(f"cover  {name:40} {user[name]:10}")
    for name in sorted(set(user) - set(names)):
        print(f"note   {name}: in the data, named in no Cover points table")


if __name__ == "__main__":
    main()
    for problem in problems:
        print("ERROR  " + problem)
    print(f"coverage: {f'FAILED, {len(problems)} problems' if problems else 'passed'}")
    sys.exit(1 if problems else 0)
