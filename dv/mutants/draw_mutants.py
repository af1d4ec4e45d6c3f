#!/usr/bin/env python3
"""Draws RTL lines with shuf and gives each a one-line fault from a fixed list of operators.

Appends rows to dv/mutants/mutants.tsv; rows already there are never redrawn or changed. With
--replace-gone, a unit's rows whose line is gone leave the table and as many new rows are drawn.
New rows are split between control and data so that the table comes as close to half control as
they allow.
These are deliberate test bugs, applied only to a copy of the RTL by run_mutants.py.
"""
import argparse
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\tbench\ttest"

# Operators in the order they are tried on a line; the first that applies is used
OPERATORS = [
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("xor-to-or", r"\^", "|"),
]

CONTROL_WORDS = re.compile(r"\b(state|valid|ready|start|done|busy|fire|count|pending|phase|"
                           r"full|empty|enable|_en|abort|finish|idle|stall|last|first)\b|"
                           r"(state|valid|ready|done|busy|fire|count|pending|full|empty)")


def candidate_lines(files):
    rows = []
    for path in files:
        with open(path, encoding="ascii") as handle:
            for number, text in enumerate(handle, start=1):
                code = text.split("//", 1)[0]
                if not code.strip() or re.match(r"\s*(module|endmodule|import|input|output|"
                                                r"localparam|parameter|typedef|logic|"
                                                r"function|endfunction|return|case|endcase|"
                                                r"default|begin|end|else\s*begin)\b", code):
                    continue
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path, number, kind, text.rstrip("\n")))
    return rows


def line_gone(row):
    """True when the row's file or line no longer holds its old text."""
    _, _, _, path, number, old = row.split("\t")[:6]
    if not os.path.exists(path):
        return True
    with open(path, encoding="ascii") as handle:
        lines = handle.readlines()
    return int(number) > len(lines) or lines[int(number) - 1].strip() != old


def mutate(text):
    code, sep, comment = text.partition("//")
    for _, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return new_code + sep + comment
    return None


def shuffle(items, seed):
    """Orders items with shuf, seeded by a byte stream derived from the seed."""
    source = f"/tmp/ufd_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text, text=True,
                            capture_output=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="module name, for example ufd_forest")
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=0)
    parser.add_argument("--replace-gone", action="store_true",
                        help="drop this unit's rows whose line no longer reads as drawn, and draw as many")
    parser.add_argument("--bench", required=True)
    parser.add_argument("--test", required=True, help="tests of the bench joined by +")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--table", default=TABLE, help="the block's table of mutants")
    parser.add_argument("--prefix", default="M", help="letter of the block's row names")
    options = parser.parse_args()
    table = options.table

    rows = []
    if os.path.exists(table):
        with open(table, encoding="ascii") as handle:
            rows = [line.rstrip("\n") for line in handle if line.strip()][1:]
    next_id = max([int(row.split("\t")[0][1:]) for row in rows] + [0]) + 1
    count = options.count
    if options.replace_gone:
        gone = [row for row in rows if row.split("\t")[1] == options.unit and line_gone(row)]
        rows = [row for row in rows if row not in gone]
        count = len(gone)
        for row in gone:
            print(f"dropped {row.split(chr(9))[0]}, its line is gone")
        with open(table, "w", encoding="ascii") as handle:
            handle.writelines(line + "\n" for line in [HEADER] + rows)
    if count <= 0:
        print("nothing to draw")
        return
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in rows}

    # New rows bring the whole table as close to half control as they can
    control_rows = sum(1 for row in rows if row.split("\t")[2] == "control")
    want_control = min(count, max(0, (len(rows) + count + 1) // 2 - control_rows))

    lines = [row for row in candidate_lines(options.files) if (row[0], str(row[1])) not in taken]
    keys = [f"{path}:{number}" for path, number, _, _ in lines]
    order = shuffle(keys, options.seed)
    by_key = {f"{path}:{number}": (path, number, kind, text) for path, number, kind, text in lines}
    chosen = []
    for kind, limit in (("control", want_control), ("data", count - want_control)):
        for key in order:
            path, number, line_kind, text = by_key[key]
            if line_kind == kind and len([c for c in chosen if c[2] == kind]) < limit:
                chosen.append(by_key[key])
    for key in order:
        if len(chosen) >= count:
            break
        if by_key[key] not in chosen:
            chosen.append(by_key[key])

    with open(table, "a" if rows else "w", encoding="ascii") as handle:
        if not rows:
            handle.write(HEADER + "\n")
        for path, number, kind, text in sorted(chosen, key=lambda c: (c[0], c[1])):
            new = mutate(text)
            handle.write(f"{options.prefix}{next_id:02d}\t{options.unit}\t{kind}\t{path}\t{number}\t"
                         f"{text.strip()}\t{new.strip()}\t{options.bench}\t{options.test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
