#!/usr/bin/env python3
"""Draw a unit's share of mutant lines with shuf and append them to the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\n"

# FAULT OPERATORS
# tried in this order on the drawn line; the first that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![=>])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|~^])&(?![&=])", "|"),
    (r"(?<![&|~^])\|(?![|=])", "&"),
    (r"\^", "&"),
    (r"!(?!=)", ""),
    (r"~(?![&|^])", ""),
]

CONTROL = re.compile(r"\b(if|case|state|next|busy|done|valid|start|phase|en|enable|ready)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|import|module|endmodule|input|output|inout|parameter|localparam|typedef|"
                  r"logic|wire|reg|bit|int|genvar|function|endfunction|task|endtask|begin|end\b|else\s*$|"
                  r"case\s*\(|endcase|default:|always|assign\s+\w+\s*=\s*\w+;\s*$|\)|\()")


def candidates(files):
    rows = []
    for path in files:
        lines = (ROOT / path).read_text().splitlines()
        for number, text in enumerate(lines, 1):
            code = text.split("//", 1)[0]
            # parameter checks at elaboration are not logic
            following = " ".join(lines[number:number + 2])
            if "$error" in following or "$fatal" in following:
                continue
            # reset branches are left out: inverting one only breaks every test at once
            if not code.strip() or SKIP.match(code) or "rst_n" in code:
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((kind, path, number, text))
    return rows


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        # a nonblocking assignment is not a comparison
        scan = re.sub(r"^(\s*[\w\[\]\.:]+\s*)<=", lambda m: m.group(1) + "\0\0", code)
        match = re.search(pattern, scan)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return new + ("//" + comment if comment else "")
    return None


def shuf(lines, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutant_seed"
    seed_file.parent.mkdir(exist_ok=True)
    seed_file.write_bytes(source)
    out = subprocess.run(["shuf", f"--random-source={seed_file}"], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return out.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("test", help="test that is expected to catch the unit's mutants")
    parser.add_argument("files", nargs="+")
    parser.add_argument("--count", type=int, default=3)
    parser.add_argument("--seed", default="tj")
    args = parser.parse_args()
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = TABLE.read_text().splitlines()[1:]
    if any(row.split("\t")[1] == args.unit for row in rows):
        sys.exit(f"{args.unit} already has rows; draws only add rows for units without them")
    pool = candidates(args.files)
    keyed = [f"{i}" for i in range(len(pool))]
    order = [pool[int(k)] for k in shuf(keyed, f"{args.seed}-{args.unit}")]
    control_wanted = (args.count + 1) // 2
    picked = []
    for kind in ("control", "data"):
        want = control_wanted if kind == "control" else args.count - control_wanted
        picked += [row for row in order if row[0] == kind][:want]
    # rows that left the table keep their numbers retired
    next_id = max([int(row.split("\t")[0][1:]) for row in rows] + [18]) + 1
    with TABLE.open("a") as table:
        for kind, path, number, text in picked:
            new = mutate(text)
            table.write(f"M{next_id:02d}\t{args.unit}\t{kind}\t{path}\t{number}\t{text.strip()}\t"
                        f"{new.strip()}\t{args.test}\n")
            next_id += 1
    print(f"{len(picked)} rows added for {args.unit}")


if __name__ == "__main__":
    main()
