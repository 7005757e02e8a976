#!/usr/bin/env python3
"""Checks the merged coverage of every RTL file against the limit, the test plan's cover points
against the data, and both against the list of expected misses."""
import argparse
import glob
import re
import sys

KINDS = ("line", "branch")
LABEL = re.compile(r"^\s*(cp_[A-Za-z0-9_]+)\s*:\s*$")
FIGURE_ENTRY = re.compile(r"^(\S+)\s+(line|branch)\s+(\S+)\s+([0-9]+(?:\.[0-9]+)?)%\s+(\S.*)$")
POINT_ENTRY = re.compile(r"^(\S+)\s+(cp_[A-Za-z0-9_]+)\s+(\S.*)$")
TEST_ENTRY = re.compile(r"^\S+\s+test\s+\S+\s+\S")
EXCLUSION = re.compile(r'^\s*coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:-(\d+))?\s*$')


def read_line(line, where):
    """Returns the fields and the count of a point line of a coverage file, or None."""
    if not line.startswith("C '"):
        return None
    body, _, count = line.rstrip("\n").rpartition("' ")
    if not body or not count.isdigit():
        raise ValueError(f"{where} is not a coverage point")
    fields = {}
    for item in body[3:].split("\001"):
        if "\002" in item:
            key, value = item.split("\002", 1)
            fields[key] = value
    return fields, int(count)


def read_points(path):
    """Yields the fields and the count of every point of a coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            point = read_line(line, f"line {number}")
            if point:
                yield point


def read_plan(patterns):
    """Returns the labels of the cover points in the files of the plan, in order."""
    plan = []
    for name in [name for pattern in patterns for name in sorted(glob.glob(pattern))]:
        with open(name, encoding="utf-8") as handle:
            for line in handle:
                match = LABEL.match(line)
                if match and match.group(1) not in plan:
                    plan.append(match.group(1))
    return plan


def read_exclusions(path):
    """Returns the line ranges of the coverage_off rules of a Verilator configuration file.

    The comment "// match: <text>" above a rule gives text that the first line of its range
    must hold, so that a rule which an edit of the file moved off its code is found."""
    ranges = {}
    anchor = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if text.startswith("// match:"):
                anchor = text[len("// match:"):].strip()
                continue
            match = EXCLUSION.match(line)
            if match:
                name = match.group(1)
                first = int(match.group(2))
                last = int(match.group(3) or first)
                if not anchor:
                    raise ValueError(f"line {number}: the rule has no match comment")
                with open(name, encoding="utf-8") as source:
                    lines = source.read().split("\n")
                if first > len(lines) or anchor not in lines[first - 1]:
                    raise ValueError(f"line {number}: line {first} of {name} does not hold "
                                     f"{anchor!r}")
                ranges.setdefault(name, []).append((first, last))
                anchor = None
            elif text.startswith("coverage_off"):
                raise ValueError(f"line {number}: cannot read the rule {text!r}")
    return ranges


def excluded(ranges, name, line):
    return line is not None and line.isdigit() and any(
        first <= int(line) <= last for first, last in ranges.get(name, ()))


def read_expected(path, scope, plan):
    """Returns the expected misses of one scope as {item: (figure, reason)}, and the errors.

    A line or branch item is the pair (kind, file), a cover point item is its label."""
    entries = {}
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            if TEST_ENTRY.match(text):
                # Expected failures of tests, which the test runner reads
                continue
            figure_match = FIGURE_ENTRY.match(text)
            point_match = POINT_ENTRY.match(text)
            if figure_match:
                target, kind, unit, figure, reason = figure_match.groups()
                item = (kind, unit)
                figure = float(figure)
            elif point_match:
                target, item, reason = point_match.groups()
                figure = None
                if item not in plan:
                    errors.append(f"{where}: {item} is not a cover point of the plan")
                    continue
            else:
                errors.append(f"{where}: cannot read the entry")
                continue
            if target != scope:
                continue
            if item in entries:
                errors.append(f"{where}: {item} is listed twice for {scope}")
                continue
            entries[item] = (figure, reason)
    return entries, errors


def percent(hit, total):
    return 100.0 * hit / total


def shown(hit, total):
    if not total:
        return f"{'none':>21}"
    return f"{percent(hit, total):5.1f}% ({hit:5d}/{total:5d})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--plan", nargs="+", required=True, help="files of cover points")
    parser.add_argument("--limit", type=float, required=True, help="percent for every file")
    parser.add_argument("--expected", required=True, help="list of expected misses")
    parser.add_argument("--scope", required=True, help="make target whose entries apply")
    parser.add_argument("--prefix", default="rtl/", help="files whose points are measured")
    parser.add_argument("--sources", nargs="*", default=[],
                        help="files that must hold points in the data")
    parser.add_argument("--units", help="table of the figures of every file to write")
    parser.add_argument("--uncovered", help="list of the source points no instance covered")
    parser.add_argument("--exclusions", help="Verilator configuration file of the exclusions")
    parser.add_argument("--tests", nargs="*", default=[],
                        help="data of each test, to name the tests that hit each cover point")
    args = parser.parse_args()
    failed = False
    misses = []

    plan = read_plan(args.plan)
    if not plan:
        print("cover points: none found in " + " ".join(args.plan))
        return 1
    try:
        expected, errors = read_expected(args.expected, args.scope, plan)
    except OSError as error:
        print(f"expected misses: {error}")
        return 1
    for error in errors:
        print("expected misses: " + error)
    if errors:
        return 1

    # Every image is built with the exclusions, and they are applied here again, so that data
    # written before a rule was added is measured as a new build would be.
    ranges = {}
    if args.exclusions:
        try:
            ranges = read_exclusions(args.exclusions)
        except (OSError, ValueError) as error:
            print(f"exclusions: {error}")
            return 1

    # POINTS OF THE DATA
    # A source point is its file, kind, line, column and comment. Merged over the instances it
    # counts once, covered when any instance covered it. Per instance the hierarchy is part of it.
    merged = {}
    instances = {}
    hits = {}
    try:
        for fields, count in read_points(args.data):
            kind = fields.get("t")
            name = fields.get("f", "")
            if kind == "user" and fields.get("o") in plan:
                hits[fields["o"]] = hits.get(fields["o"], 0) + count
            if kind not in KINDS or not name.startswith(args.prefix):
                continue
            if excluded(ranges, name, fields.get("l")):
                continue
            source = (name, kind, fields.get("l"), fields.get("n"), fields.get("o"))
            merged[source] = merged.get(source, False) or count > 0
            instance = source + (fields.get("h"),)
            instances[instance] = instances.get(instance, False) or count > 0
    except (OSError, ValueError) as error:
        print(f"coverage: cannot read {args.data}: {error}")
        return 1
    if not merged:
        print(f"coverage: no line or branch point of {args.prefix} in {args.data}")
        return 1

    def tally(points):
        table = {}
        for key, covered in points.items():
            hit, total = table.get((key[0], key[1]), (0, 0))
            table[(key[0], key[1])] = (hit + covered, total + 1)
        return table

    merged_table = tally(merged)
    instance_table = tally(instances)
    units = sorted({key[0] for key in merged})
    empty = sorted({name for pattern in args.sources for name in glob.glob(pattern)} - set(units))

    # FIGURES OF EVERY FILE
    rows = [f"{'file':34} {'kind':6} {'merged over instances':>23}  {'per instance':>23}"]
    for unit in sorted(units + empty):
        if unit in empty:
            # A file without a single point in the data ran in no test, or holds declarations only
            misses.append(("line", unit))
            rows.append(f"{unit:34} {'line':6} {'no point in the data':>23}  {'':>23}  UNDER LIMIT")
            continue
        for kind in KINDS:
            hit, total = merged_table.get((unit, kind), (0, 0))
            each_hit, each_total = instance_table.get((unit, kind), (0, 0))
            verdict = ""
            if total and percent(hit, total) < args.limit:
                misses.append((kind, unit))
                verdict = "  UNDER LIMIT"
            rows.append(f"{unit:34} {kind:6} {shown(hit, total):>23}  "
                        f"{shown(each_hit, each_total):>23}{verdict}")
    for kind in KINDS:
        hit = sum(merged_table.get((unit, kind), (0, 0))[0] for unit in units)
        total = sum(merged_table.get((unit, kind), (0, 0))[1] for unit in units)
        each_hit = sum(instance_table.get((unit, kind), (0, 0))[0] for unit in units)
        each_total = sum(instance_table.get((unit, kind), (0, 0))[1] for unit in units)
        rows.append(f"{'all files':34} {kind:6} {shown(hit, total):>23}  "
                    f"{shown(each_hit, each_total):>23}")
    print("\n".join(rows))
    if args.units:
        with open(args.units, "w", encoding="utf-8") as handle:
            handle.write("\n".join(rows) + "\n")
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as handle:
            for unit, kind, line, column, comment in sorted(
                    (key for key, covered in merged.items() if not covered),
                    key=lambda key: (key[0], int(key[2] or 0), key[1], key[3] or "", key[4] or "")):
                handle.write(f"{unit}:{line}:{column}  {kind}  {comment}\n")
    print(f"coverage: limit {args.limit:.0f}% of lines and of branches in every file, "
          "merged over its instances and the tests")

    # COVER POINTS
    # The data of one test is named after the test, and only its user points are read.
    hit_by = {}
    for path in args.tests:
        test = re.sub(r"\.dat$", "", path.rsplit("/", 1)[-1])
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                for line in handle:
                    if "\002user" not in line:
                        continue
                    point = read_line(line, path)
                    if point is None:
                        raise ValueError("a user point outside a point line")
                    fields, count = point
                    if count and fields.get("t") == "user" and fields.get("o") in plan:
                        hit_by.setdefault(fields["o"], set()).add(test)
        except (OSError, ValueError) as error:
            print(f"coverage: cannot read {path}: {error}")
            return 1
    for label in plan:
        if label not in hits:
            misses.append(label)
            print(f"cover {label}: MISSING from the coverage data")
        elif hits[label] == 0:
            misses.append(label)
            print(f"cover {label}: NOT HIT")
        else:
            tests = ", ".join(sorted(hit_by.get(label, ())))
            print(f"cover {label}: hit {hits[label]}" + (f" by {tests}" if tests else ""))

    # MISSES AGAINST THE LIST
    # A listed item that is met fails as well, so that the list can only shrink, and so does a
    # figure that fell below the one listed.
    def name(item):
        return item if isinstance(item, str) else f"{item[0]} {item[1]}"

    for item in misses:
        if item in expected:
            figure, reason = expected[item]
            last = f" (listed at {figure:.1f}%)" if figure is not None else ""
            print(f"expected miss: {name(item)}{last}: {reason}")
            if figure is not None:
                hit, total = merged_table.get((item[1], item[0]), (0, 0))
                now = round(percent(hit, total), 1) if total else 0.0
                if now < figure:
                    print(f"FAIL {name(item)}: {now:.1f}% is below the listed {figure:.1f}%")
                    failed = True
        else:
            print(f"FAIL {name(item)}: missed and not in {args.expected} for {args.scope}")
            failed = True
    for item in expected:
        if item in misses:
            continue
        if not isinstance(item, str) and (item[1], item[0]) not in merged_table:
            print(f"FAIL {name(item)}: listed for {args.scope}, but the data hold no such file")
            failed = True
            continue
        print(f"FAIL {name(item)}: met but listed as an expected miss for {args.scope}; "
              "remove its entry")
        failed = True
    count = sum(item in expected for item in misses)
    print(f"coverage: {count} expected misses, {len(misses) - count} unexpected")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
