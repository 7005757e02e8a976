#!/usr/bin/env python3
"""Checks the merged coverage against its limits, the test plan's cover points and the list of
expected misses."""
import argparse
import glob
import re
import sys

FIGURE = re.compile(r"^\s*(line|branch)\s*:\s*([0-9.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
LABEL = re.compile(r"^\s*(cp_[A-Za-z0-9_]+)\s*:\s*$")
ENTRY = re.compile(r"^(\S+)\s+(line|branch)\s+([0-9]+(?:\.[0-9]+)?)%\s+(\S.*)$"
                   r"|^(\S+)\s+(cp_[A-Za-z0-9_]+)\s+(\S.*)$")


def read_points(path):
    """Yields the fields and the count of every point of a coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\001"):
                if "\002" in item:
                    key, value = item.split("\002", 1)
                    fields[key] = value
            yield fields, int(count)


def read_expected(path, scope, plan):
    """Returns the expected misses of one scope as {item: (figure, reason)}, and the errors."""
    entries = {}
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            match = ENTRY.match(text)
            if not match:
                errors.append(f"{where}: cannot read the entry")
                continue
            if match.group(1):
                target, item, figure, reason = match.group(1, 2, 3, 4)
                figure = float(figure)
            else:
                target, item, reason = match.group(5, 6, 7)
                figure = None
                if item not in plan:
                    errors.append(f"{where}: {item} is not a cover point of the plan")
                    continue
            if target != scope:
                continue
            if item in entries:
                errors.append(f"{where}: {item} is listed twice for {scope}")
                continue
            entries[item] = (figure, reason)
    return entries, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--summary", required=True, help="verilator_coverage summary")
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--plan", nargs="+", required=True, help="files of cover points")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--expected", required=True, help="list of expected misses")
    parser.add_argument("--scope", required=True, help="make target whose entries apply")
    args = parser.parse_args()
    failed = False
    misses = []

    # COVER POINTS OF THE PLAN
    plan = []
    files = [name for pattern in args.plan for name in sorted(glob.glob(pattern))]
    for name in files:
        with open(name, encoding="utf-8") as handle:
            for line in handle:
                match = LABEL.match(line)
                if match and match.group(1) not in plan:
                    plan.append(match.group(1))
    if not plan:
        print("cover points: none found in " + " ".join(args.plan))
        return 1

    # EXPECTED MISSES
    try:
        expected, errors = read_expected(args.expected, args.scope, plan)
    except OSError as error:
        print(f"expected misses: {error}")
        return 1
    for error in errors:
        print("expected misses: " + error)
    if errors:
        return 1

    # LINE AND BRANCH FIGURES
    figures = {}
    try:
        with open(args.summary, encoding="utf-8") as handle:
            for line in handle:
                match = FIGURE.match(line)
                if match:
                    figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    except OSError as error:
        print(f"coverage: {error}")
        return 1
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][1] == 0:
            print(f"coverage {kind}: no figure in {args.summary}")
            failed = True
            continue
        hit, total = figures[kind]
        percent = 100.0 * hit / total
        shown = f"coverage {kind}: {percent:.1f}% ({hit}/{total}), limit {args.limit:.0f}%"
        if percent < args.limit:
            misses.append(kind)
            print(f"{shown}, UNDER LIMIT")
        else:
            print(f"{shown}, met")

    # COVER POINTS
    hits = {}
    try:
        for fields, count in read_points(args.data):
            if fields.get("t") == "user" and fields.get("o") in plan:
                label = fields["o"]
                hits[label] = hits.get(label, 0) + count
    except (OSError, ValueError) as error:
        print(f"coverage: cannot read {args.data}: {error}")
        return 1
    for label in plan:
        if label not in hits:
            misses.append(label)
            print(f"cover {label}: MISSING from the coverage data")
        elif hits[label] == 0:
            misses.append(label)
            print(f"cover {label}: NOT HIT")
        else:
            print(f"cover {label}: hit {hits[label]}")

    # MISSES AGAINST THE LIST
    # A listed item that is met fails as well, so that the list can only shrink,
    # and so does a figure that fell below the one listed.
    for item in misses:
        if item in expected:
            figure, reason = expected[item]
            last = f" (listed at {figure:.1f}%)" if figure is not None else ""
            print(f"expected miss: {item}{last}: {reason}")
            if figure is not None:
                hit, total = figures[item]
                if round(100.0 * hit / total, 1) < figure:
                    print(f"FAIL {item}: {100.0 * hit / total:.1f}% is below the listed {figure:.1f}%")
                    failed = True
        else:
            print(f"FAIL {item}: missed and not in {args.expected} for {args.scope}")
            failed = True
    for item in expected:
        if item not in misses and (item in hits or item in figures):
            print(f"FAIL {item}: met but listed as an expected miss for {args.scope}; "
                  "remove its entry")
            failed = True
    count = sum(item in expected for item in misses)
    print(f"coverage: {count} expected misses, {len(misses) - count} unexpected")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
