#!/usr/bin/env python3
"""Checks the merged coverage against its limits and the test plan's cover points."""
import argparse
import glob
import re
import sys

FIGURE = re.compile(r"^\s*(line|branch)\s*:\s*([0-9.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
LABEL = re.compile(r"^\s*(cp_[A-Za-z0-9_]+)\s*:\s*$")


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--summary", required=True, help="verilator_coverage summary")
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--plan", nargs="+", required=True, help="files of cover points")
    parser.add_argument("--limit", type=float, default=90.0)
    args = parser.parse_args()
    failed = False

    # LINE AND BRANCH FIGURES
    figures = {}
    with open(args.summary, encoding="utf-8") as handle:
        for line in handle:
            match = FIGURE.match(line)
            if match:
                figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][1] == 0:
            print(f"coverage {kind}: no figure in {args.summary}")
            failed = True
            continue
        hit, total = figures[kind]
        percent = 100.0 * hit / total
        verdict = "met" if percent >= args.limit else "UNDER LIMIT"
        print(f"coverage {kind}: {percent:.1f}% ({hit}/{total}), limit {args.limit:.0f}%, {verdict}")
        failed |= percent < args.limit

    # COVER POINTS
    expected = []
    files = [name for pattern in args.plan for name in sorted(glob.glob(pattern))]
    for name in files:
        with open(name, encoding="utf-8") as handle:
            for line in handle:
                match = LABEL.match(line)
                if match and match.group(1) not in expected:
                    expected.append(match.group(1))
    if not expected:
        print("cover points: none found in " + " ".join(args.plan))
        return 1
    hits = {}
    for fields, count in read_points(args.data):
        if fields.get("t") == "user" and fields.get("o") in expected:
            label = fields["o"]
            hits[label] = hits.get(label, 0) + count
    for label in expected:
        if label not in hits:
            print(f"cover {label}: MISSING from the coverage data")
            failed = True
        elif hits[label] == 0:
            print(f"cover {label}: NOT HIT")
            failed = True
        else:
            print(f"cover {label}: hit {hits[label]}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
