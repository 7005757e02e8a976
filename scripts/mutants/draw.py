#!/usr/bin/env python3
"""Draws one-line RTL mutants into the mutant table; later draws add rows."""
import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
WRAPPERS = {"tmw_ram_1r1w.sv", "tmw_sync.sv", "tmw_rst_sync.sv", "tmw_clk_gate.sv"}
SKIP_START = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|typedef|parameter|"
    r"localparam|module|endmodule|import|package|endpackage|function|endfunction|"
    r"task|endtask|genvar|generate|endgenerate|for)\b|^\s*`")
ASSERTION = re.compile(
    r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|"
    r"disable iff)\b|\$(error|fatal|warning|info|display|isunknown|past|rose|fell|stable)\b")
ALWAYS = re.compile(r"\balways_(ff|comb)\b")
CONTROL = re.compile(r"\b(if|case|casez|unique|priority)\b|\w*(state|valid|ready|grant)\w*",
                     re.IGNORECASE)
RESET_TEST = re.compile(r"\bif \(!?\w*rst\w*\)")


def load_operators(path):
    operators = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            name, rest = line.split(" : ", 1)
            pattern, replacement = rest.rsplit(" =>", 1)
            operators.append((name.strip(), re.compile(pattern), replacement.strip()))
    return operators


def split_comment(line):
    index = line.find("//")
    if index < 0:
        return line.rstrip(), ""
    return line[:index].rstrip(), line[index:]


def scan(path):
    """Yields (line number, line, control) for lines a mutant may change."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    in_comment = False
    skip_depth = 0
    in_assertion = False
    always_depth = None
    reset_depth = None
    for number, line in enumerate(lines, 1):
        code, _ = split_comment(line)
        if in_comment:
            if "*/" in code:
                in_comment = False
            continue
        if "/*" in code:
            in_comment = "*/" not in code
            continue

        # Assertion code and text left out of synthesis
        if re.match(r"^\s*`(ifndef|ifdef)\s+(SYNTHESIS|VERILATOR|FORMAL)\b", code):
            skip_depth = 1
            continue
        if skip_depth:
            if re.match(r"^\s*`if", code):
                skip_depth += 1
            elif re.match(r"^\s*`endif\b", code):
                skip_depth -= 1
            continue
        if re.search(r"\b(property|sequence)\b", code) and not re.search(r"\bend(property|sequence)\b", code):
            in_assertion = True
        if in_assertion:
            if re.search(r"\bend(property|sequence)\b", code):
                in_assertion = False
            continue

        # Blocks of always_ff and always_comb
        inside = always_depth is not None
        if ALWAYS.search(code):
            always_depth = 0
            inside = True
        if always_depth is not None:
            always_depth += len(re.findall(r"\b(begin|case|casez|casex)\b", code))
            always_depth -= len(re.findall(r"\b(end|endcase)\b", code))
            if always_depth <= 0 and (code.rstrip().endswith(";") or re.search(r"\bend(case)?\b", code)):
                always_depth = None

        # Reset tests and the reset branch below them
        if reset_depth is not None:
            reset_depth += len(re.findall(r"\bbegin\b", code))
            reset_depth -= len(re.findall(r"\bend\b", code))
            if reset_depth <= 0:
                reset_depth = None
            continue
        if RESET_TEST.search(code):
            if re.search(r"\bbegin\s*$", code):
                reset_depth = 1
            continue

        if not code.strip() or SKIP_START.match(code) or ASSERTION.search(code):
            continue
        yield number, line, inside and bool(CONTROL.search(code))


def mutate(line, operators, start):
    """Applies the first operator from place start on that changes the line."""
    code, comment = split_comment(line)
    indent = code[:len(code) - len(code.lstrip())]
    for step in range(len(operators)):
        name, pattern, replacement = operators[(start + step) % len(operators)]
        new_code = pattern.sub(replacement, code.strip(), count=1)
        if new_code != code.strip():
            new_line = indent + new_code + ((" " + comment) if comment else "")
            return name, new_line
    return None, None


def random_stream(seed, path, size=1 << 20):
    with open(path, "wb") as handle:
        counter = 0
        while counter * 32 < size:
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
            counter += 1


def shuffled(items, stream):
    if not items:
        return []
    result = subprocess.run(["shuf", f"--random-source={stream}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def literal(text):
    text = text.strip()
    return f"``{text}``" if text else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="tamaraw-mutants")
    parser.add_argument("--table", default="dv/mutants/table.rst")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    table = os.path.join(root, args.table)
    operators = load_operators(os.path.join(HERE, "operators.txt"))

    taken = set()
    last_id = 0
    draws = 0
    if os.path.exists(table):
        with open(table, encoding="utf-8") as handle:
            text = handle.read()
        for match in re.finditer(r"^   \* - m(\d+)\n     - ``([^`]+)``", text, re.MULTILINE):
            last_id = max(last_id, int(match.group(1)))
            taken.add(match.group(2))
        draws = len(re.findall(r"^Draw \d+", text, re.MULTILINE))
        # Ids of rows that left the table are named in its text and never reused
        for match in re.finditer(r"\bm(\d+)\b", text):
            last_id = max(last_id, int(match.group(1)))

    control = []
    other = []
    lines = {}
    files = sorted(glob.glob(os.path.join(root, "rtl", "*.sv")))
    for path in files:
        name = os.path.basename(path)
        if name.endswith("_pkg.sv") or name in WRAPPERS:
            continue
        relative = os.path.relpath(path, root)
        for number, line, is_control in scan(path):
            location = f"{relative}:{number}"
            if location in taken or mutate(line, operators, 0)[0] is None:
                continue
            lines[location] = line
            (control if is_control else other).append(location)

    with tempfile.TemporaryDirectory() as folder:
        stream = os.path.join(folder, "stream")
        random_stream(f"{args.seed}:{draws + 1}", stream)
        control = shuffled(control, stream)
        other = shuffled(other, stream)

    half = args.count // 2
    picked = control[:half] + other[:args.count - half]
    if len(picked) < args.count:
        spare = control[half:] + other[args.count - half:]
        picked += spare[:args.count - len(picked)]
    if len(picked) < args.count:
        print(f"only {len(picked)} lines could be drawn", file=sys.stderr)

    rows = []
    for offset, location in enumerate(picked):
        number = last_id + offset + 1
        operator, new_line = mutate(lines[location], operators, number - 1)
        rows.append((f"m{number:02d}", location, operator, lines[location], new_line,
                     location in control))

    os.makedirs(os.path.dirname(table), exist_ok=True)
    with open(table, "a", encoding="utf-8") as out:
        if draws == 0:
            out.write(
                "Mutant table\n"
                "============\n\n"
                "Every row below is a deliberate test bug. It is applied to a copy of the RTL\n"
                "in the build folder, never to the design, and its catching test must fail on\n"
                "it by a check, an assertion or the cycle watchdog. The rows were drawn by\n"
                "``scripts/mutants/draw.py`` and only the catching test column is written by\n"
                "hand. A row leaves the table only when it does not build or its line is gone.\n")
        out.write(f"\nDraw {draws + 1}\n-------\n\n")
        out.write(f"Seed ``{args.seed}:{draws + 1}``, {sum(row[5] for row in rows)} lines of "
                  f"control logic and {sum(not row[5] for row in rows)} others.\n\n")
        out.write(".. list-table::\n   :header-rows: 1\n\n"
                  "   * - Id\n     - Location\n     - Operator\n     - Old text\n"
                  "     - New text\n     - Catching test\n")
        for ident, location, operator, old, new, _ in rows:
            out.write(f"   * - {ident}\n     - {literal(location)}\n     - {operator}\n"
                      f"     - {literal(old)}\n     - {literal(new)}\n     -\n")
    print(f"{len(rows)} rows added to {os.path.relpath(table)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
