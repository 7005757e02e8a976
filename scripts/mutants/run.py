#!/usr/bin/env python3
"""Runs each mutant of the table on a copy of the RTL against its catching test."""
import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys

ROW = re.compile(r"^   \* - (m\d+)\n((?:     - .*\n|     -\n)+)", re.MULTILINE)
COPIED = ("rtl", "dv")


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    for match in ROW.finditer(text):
        cells = [cell[7:].strip() if len(cell) > 6 else "" for cell in match.group(2).splitlines()]
        cells = [cell[2:-2] if cell.startswith("``") and cell.endswith("``") else cell
                 for cell in cells]
        if len(cells) != 5:
            sys.exit(f"{path}: row {match.group(1)} has {len(cells) + 1} cells, expected 6")
        location, operator, old, new, test = cells
        file_name, line = location.rsplit(":", 1)
        rows.append({"id": match.group(1), "file": file_name, "line": int(line),
                     "operator": operator, "old": old, "new": new, "test": test})
    return rows


def runner(args, root, out, test):
    results = os.path.join(out, "results.json")
    command = [sys.executable, os.path.join(args.repo, "dv", "run_tests.py"),
               "--root", root, "--list", args.list, "--only", test, "--jobs", "1",
               "--out", out, "--results", results, "--timeout", str(args.timeout),
               "--build", args.sim_build, "--run", args.sim_run]
    with open(os.path.join(out, "runner.log"), "w", encoding="utf-8") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL, check=False)
    if not os.path.exists(results):
        return None
    with open(results, encoding="utf-8") as handle:
        found = [item for item in json.load(handle) if item["name"] == test]
    return found[0] if found else None


def verdict(result):
    if result is None:
        return "not run: the runner gave no result"
    status = result["status"]
    if status == "pass":
        return "survived"
    if status == "build":
        return "no kill: build error"
    if status == "timeout":
        return "no kill: wall-clock time out"
    if result["error_text"]:
        return "killed"
    return "no kill: failed without error text (" + result["reason"] + ")"


def run_mutant(args, row):
    folder = os.path.join(args.out, row["id"])
    root = os.path.join(folder, "tree")
    shutil.rmtree(folder, ignore_errors=True)
    for name in COPIED:
        shutil.copytree(os.path.join(args.repo, name), os.path.join(root, name), symlinks=True)
    target = os.path.join(root, row["file"])
    if not os.path.exists(target):
        return row, "not run: file gone"
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        # A line that only moved is still the drawn line, so it is found by its
        # text, the nearest to its drawn place where the text occurs more than once
        moved = [number for number, line in enumerate(lines, 1) if line.strip() == row["old"]]
        if not moved:
            return row, "not run: line gone or changed"
        nearest = min(abs(number - row["line"]) for number in moved)
        closest = [number for number in moved if abs(number - row["line"]) == nearest]
        if len(closest) != 1:
            return row, "not run: line gone or changed"
        row = dict(row, line=closest[0])
    old = lines[row["line"] - 1]
    lines[row["line"] - 1] = old[:len(old) - len(old.lstrip())] + row["new"]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    out = os.path.join(folder, "out")
    os.makedirs(out, exist_ok=True)
    return row, verdict(runner(args, root, out, row["test"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/table.rst")
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--ids", default="", help="ids to run, all by default")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--sim-build", required=True)
    parser.add_argument("--sim-run", required=True)
    args = parser.parse_args()
    args.repo = os.path.abspath(".")
    args.out = os.path.abspath(args.out)

    if not os.path.exists(args.table):
        print(f"mutants: {args.table} missing")
        return 1
    rows = read_table(args.table)
    wanted = args.ids.replace(",", " ").split()
    if wanted:
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("mutants: no row to run")
        return 1

    outcome = {}
    runnable = []
    for row in rows:
        if not row["test"]:
            outcome[row["id"]] = "not run: no catching test named"
        elif row["test"].startswith("waived"):
            outcome[row["id"]] = row["test"]
        else:
            runnable.append(row)

    # CLEAN RUN
    # A kill means nothing unless the catching test passes on the real RTL.
    clean = {}
    for test in sorted({row["test"] for row in runnable}):
        out = os.path.join(args.out, "clean", test)
        shutil.rmtree(out, ignore_errors=True)
        os.makedirs(out)
        result = runner(args, args.repo, out, test)
        clean[test] = result is not None and result["status"] == "pass"
    mutants = []
    for row in runnable:
        if clean[row["test"]]:
            mutants.append(row)
        else:
            outcome[row["id"]] = f"not run: {row['test']} fails on the unchanged RTL"

    # MUTANTS
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        for row, result in pool.map(lambda row: run_mutant(args, row), mutants):
            outcome[row["id"]] = result

    summary = []
    for row in rows:
        summary.append(f"{row['id']}  {row['file']}:{row['line']}  {row['test'] or '-'}  "
                       f"{outcome[row['id']]}")
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(summary) + "\n")
    print("\n".join(summary))
    killed = sum(outcome[row["id"]] == "killed" for row in rows)
    waived = sum(outcome[row["id"]].startswith("waived") for row in rows)
    print(f"{killed} killed, {waived} waived, {len(rows) - killed - waived} not killed")
    return 0 if killed + waived == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
