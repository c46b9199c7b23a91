#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table.

Candidate lines are shuffled with shuf from a fixed random source, so a draw
can be repeated. Each drawn line takes the first operator of the fixed list
that applies to it. Rows are only ever added.
"""
import argparse
import csv
import pathlib
import re
import subprocess

TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"\s<\s", " <= "),
    (r"\s>\s", " >= "),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\^", "|"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\[0\]", "[1]"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|count|full|empty|busy|grant|last|hold|stall|free|lock|retry|pending)\w*",
    re.IGNORECASE,
)


def strip_comment(text):
    return text.split("//", 1)[0]


def candidates(files):
    rows = []
    for path in files:
        lines = pathlib.Path(path).read_text().splitlines()
        for number, text in enumerate(lines, start=1):
            code = strip_comment(text).strip()
            if not code or code.startswith(("`", "module", "endmodule", "import", "input", "output",
                                             "parameter", "localparam", "logic", "typedef", "assert",
                                             "function", "endfunction", "end", "begin", "//")):
                continue
            if "ANG_ASSERT" in code or "ANG_COVER" in code or "$" in code:
                continue
            # elaboration-time loops and generate branches are not logic
            if code.startswith("for ") or code.startswith("for(") or ": gen_" in code:
                continue
            if mutate(code) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((path, number, kind, text))
    return rows


def mutate(code):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[: match.start()] + replacement + code[match.end():]
    return None


def shuffled(items, seed):
    source = f"ang-mutants-{seed}"
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {source})"],
        input=listing, capture_output=True, text=True, check=True)
    return [items[int(value)] for value in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("files", nargs="+")
    parser.add_argument("--seed", default="1")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    next_id = 1 + max((int(row["id"]) for row in existing), default=0)
    taken = {(row["file"], row["line"]) for row in existing}

    pool = [row for row in candidates(args.files) if (row[0], str(row[1])) not in taken]
    pool = shuffled(pool, f"{args.unit}-{args.seed}")
    control_target = args.count // 2 + args.count % 2
    picked = [row for row in pool if row[2] == "control"][:control_target]
    picked += [row for row in pool if row[2] == "data"][: args.count - len(picked)]

    write_header = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        if write_header:
            writer.writeheader()
        for path, number, kind, text in picked:
            code = strip_comment(text).strip()
            writer.writerow({
                "id": next_id, "unit": args.unit, "file": path, "line": number, "kind": kind,
                "old": code, "new": mutate(code), "test": args.test,
            })
            next_id += 1


if __name__ == "__main__":
    main()
