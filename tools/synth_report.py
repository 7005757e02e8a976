#!/usr/bin/env python3
"""Worst slack and worst path of each clock, read from a synthesis log."""
import re
import sys

SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((met|violated)\)", re.IGNORECASE)
SUMMARY = re.compile(r"^SUMMARY worst_slack (\S+)$")
NO_PATH = "no path is named"
# A constraint that synthesis could not run, or left without effect, is
# only a warning there, so the report turns it into an error.
SDC_WARNING = re.compile(r"^Warning: \[SDC-\d+\]")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_report.py SYNTH_LOG REPORT")
    log_path, report_path = sys.argv[1:]
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()

    clocks = []
    worst = None
    clock = None
    path = []
    sdc_warnings = [line for line in lines if SDC_WARNING.match(line)]
    for line in lines:
        if line.startswith("TIMING clock "):
            clock = line.split()[2]
            path = []
            clocks.append([clock, None, path])
        elif line == "TIMING end":
            clock = None
        elif clock is not None:
            path.append(line)
            match = SLACK.match(line)
            if match and clocks[-1][1] is None:
                clocks[-1][1] = float(match.group(1))
        else:
            match = SUMMARY.match(line)
            if match:
                worst = float(match.group(1))

    errors = []
    if worst is None:
        errors.append("no worst slack line in " + log_path)
    if not clocks:
        errors.append("no clock report in " + log_path)
    for line in sdc_warnings:
        errors.append("constraint not applied: " + line)
    for entry in clocks:
        name, slack, text = entry
        if slack is None and not any(NO_PATH in line for line in text):
            errors.append("no slack line for clock " + name)
            entry[1] = "missing"

    with open(report_path, "w", encoding="utf-8") as out:
        out.write("clock  worst slack (ps)\n")
        for name, slack, _ in clocks:
            if slack is None:
                slack = "no timed path"
            elif not isinstance(slack, str):
                slack = f"{slack:.1f}"
            out.write(f"{name}  {slack}\n")
        out.write(f"all  {'missing' if worst is None else f'{worst:.1f}'}\n\n")
        for name, _, text in clocks:
            out.write(f"Worst path of {name}\n")
            out.write("\n".join(text).strip() + "\n\n")
    with open(report_path, encoding="utf-8") as handle:
        print(handle.read().split("\n\n")[0])
    for error in errors:
        print("error: " + error, file=sys.stderr)
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
