#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL and append rows to the mutant table."""

import argparse
import csv
import os
import re
import subprocess
import sys

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("ones-to-zeros", r"'1\b", "'0"),
    ("zeros-to-ones", r"'0\b", "'1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("lt-to-ge", r"(?<=\s)<(?=\s)", ">="),
    ("gt-to-le", r"(?<=\s)>(?=\s)", "<="),
    ("ge-to-lt", r"(?<=\s)>=(?=\s)", "<"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|count|ptr|grant|gnt|pending|full|empty|flush|done|credit|"
    r"hazard|elig|alloc|free|stall|kill|halt|quota|budget|window|pop|push|epoch|tag_|_en\b")

RESET_TEST = re.compile(r"rst_ni?\b")

SKIP = re.compile(r"^\s*(//|`|assert|cover|import|localparam|parameter|typedef|input|output|"
                  r"logic|module|endmodule|function|endfunction|end\b|begin\b|else\s*begin|"
                  r"case|endcase|default|for\s*\(|generate|endgenerate|always|initial|\$)")


def candidate_lines(path):
    """Return (line number, text, kind) of lines an operator can change."""
    rows = []
    depth = 0
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            code = stripped.split("//")[0]

            # Skip assertions and covers to the end of their parentheses
            if depth == 0 and re.search(r"`KSC_|assert\s+property|cover\s+property", code):
                depth = max(code.count("(") - code.count(")"), 0)
                continue
            if depth > 0:
                depth = max(depth + code.count("(") - code.count(")"), 0)
                continue
            if not stripped or SKIP.match(stripped) or RESET_TEST.search(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((number, text.rstrip("\n"), kind))
    return rows


def mutate(text):
    """Apply the first operator that matches, once."""
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1) + (("//" + comment) if comment else "")
    return None, None


def shuffled(items, seed):
    """Shuffle with shuf and a fixed random source so the draw repeats."""
    source = os.path.join(os.environ.get("TMPDIR", "/tmp"), f"ksc-mutant-seed-{seed}")
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="file of 'unit test-target file...' lines")
    parser.add_argument("--table", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw only this kind, to refill the rows of one half")
    parser.add_argument("--only", help="file of 'path:line' keys, the only lines that may be drawn")
    args = parser.parse_args()

    units = []
    with open(args.units, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if words and not words[0].startswith("#"):
                units.append((words[0], words[1], words[2:]))

    existing = []
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in existing}
    allowed = None
    if args.only:
        with open(args.only, encoding="utf-8") as handle:
            allowed = {line.strip() for line in handle if line.strip()}

    # Pool every candidate line, one key per line
    pool = {"control": [], "data": []}
    facts = {}
    for unit, test, files in units:
        for path in files:
            for number, text, kind in candidate_lines(path):
                key = f"{path}:{number}"
                if (path, str(number)) in taken or (allowed is not None and key not in allowed):
                    continue
                pool[kind].append(key)
                facts[key] = (unit, test, path, number, text)

    half = args.count // 2
    if args.kind:
        picks = shuffled(pool[args.kind], args.seed)[:args.count]
    else:
        picks = shuffled(pool["control"], args.seed)[:half] + \
            shuffled(pool["data"], args.seed)[:args.count - half]
    print(f"drew {len(picks)} lines from {len(pool['control'])} control and "
          f"{len(pool['data'])} data candidates")

    rows = existing[:]
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    for key in picks:
        unit, test, path, number, text = facts[key]
        operator, new = mutate(text)
        kind = "control" if key in pool["control"] else "data"
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                     "line": str(number), "operator": operator, "old": text.strip(),
                     "new": new.strip(), "test": test})
        next_id += 1

    fields = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
    with open(args.table, "w", encoding="utf-8", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        writer.writerows(rows)
    print(f"table {args.table} holds {len(rows)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
