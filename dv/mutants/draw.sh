#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw RTL lines and propose one-line faults
# ============================================================================
# Usage: dv/mutants/draw.sh <rtl folder> <count> <control|datapath>
# Appends rows to dv/mutants/mutants.tsv. The test column is filled by hand.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
folder=$1
count=$2
class=$3
table=dv/mutants/mutants.tsv

# Fixed random source, so a draw repeats exactly
seed=$(mktemp)
trap 'rm -f "$seed"' EXIT
(yes "grassbird mutant draw" || true) | head -c 1048576 >"$seed"

if [[ ! -f $table ]]; then
  {
    echo "# Deliberate one-line faults. run.sh applies each to a copy of rtl/ and dv/ and"
    echo "# expects the named test to fail. Rows are only ever added, never edited."
    printf 'id\tfile\tline\told\tnew\ttest\tclass\n'
  } >"$table"
fi

# Candidate lines: logic statements outside assertions and declarations
candidates=$(mktemp)
trap 'rm -f "$seed" "$candidates"' EXIT
for file in $(find "$folder" -maxdepth 1 -name '*.sv' | sort); do
  awk -v file="$file" '
    /^`ifndef SYNTHESIS/ { skip = 1 }
    /^`endif/            { skip = 0; next }
    skip { next }
    /^[ \t]*\/\// || /^[ \t]*$/ { next }
    /^[ \t]*(logic|localparam|parameter|input|output|typedef|function|module|\.|\(|\)|for |return)/ { next }
    /(<=|=|if \(|\?)/ {
      class = ($0 ~ /if \(|\?|[^a-z_](valid|ready|full|empty|push|pop|accept|grant|sof|en|we|ren|wen)[^a-z_]|rst/) ? "control" : "datapath"
      printf "%s\t%s\t%d\t%s\n", class, file, NR, $0
    }
  ' "$file"
done | { grep -P "^$class\t" || true; } | cut -f2- |
  shuf --random-source="$seed" >"$candidates"

python3 - "$candidates" "$table" "$count" "$class" <<'PYTHON'
import os, random, re, sys

candidates, table, count, wanted = sys.argv[1:5]
count = int(count)

# Fixed operator list, tried in a drawn order until one applies
def swap(a, b):
    def op(text):
        pattern = re.compile(r"(?<![<>=!])" + re.escape(a) + r"(?![=<>])")
        if pattern.search(text):
            return pattern.sub(b, text, count=1)
        return None
    return op

def invert_condition(text):
    m = re.search(r"if \((.*)\) begin", text)
    return text.replace(m.group(0), f"if (!({m.group(1)})) begin", 1) if m else None

def constant(text):
    m = re.search(r"(<=|=)\s*([^;]+);", text)
    if not m or m.group(2).strip() in ("'0", "1'b0"):
        return None
    return text[: m.start(2)] + "'0;" + text[m.end(2) + 1 :]

def drop_term(text):
    m = re.search(r"\s(&&|\|\||\^|&|\|)\s+(!?[\w\.\[\]:]+)", text)
    return text[: m.start()] + text[m.end() :] if m else None

def off_by_one(text):
    m = re.search(r"(?<![\w'])(\d+)(?![\w'])", text.split("=", 1)[-1] if "=" in text else text)
    if not m:
        return None
    head = text.split("=", 1)[0] + "=" if "=" in text else ""
    rest = text[len(head):]
    m = re.search(r"(?<![\w'])(\d+)(?![\w'])", rest)
    return head + rest[: m.start()] + str(int(m.group(1)) + 1) + rest[m.end() :]

operators = [swap("==", "!="), swap("!=", "=="), swap(" < ", " <= "), swap(" > ", " >= "),
             swap("&&", "||"), swap("||", "&&"), swap(" + ", " - "), swap(" - ", " + "),
             invert_condition, constant, drop_term, off_by_one]

pool = [line.rstrip("\n").split("\t", 2) for line in open(candidates)]
pool = [(file, int(number), text) for file, number, text in pool]

# Removed rows keep their number and line, so a later draw never repeats them
removed = table.replace("mutants.tsv", "removed.tsv")
rows = list(open(table)) + (list(open(removed)) if os.path.exists(removed) else [])
existing = [line.split("\t") for line in rows if re.match(r"M\d+\t", line)]
taken = {(r[1], int(r[2])) for r in existing}
next_id = max([int(r[0][1:]) for r in existing] + [0]) + 1

added = 0
with open(table, "a") as out:
    for file, number, text in pool:
        if added == count or (file, number) in taken:
            continue
        # operator order drawn per line, the same on every run
        order = operators[:]
        random.Random(f"{file}:{number}").shuffle(order)
        for op in order:
            new = op(text)
            if new and new != text:
                out.write(f"M{next_id:03d}\t{file}\t{number}\t{text.strip()}\t{new.strip()}\tTBD\t{wanted}\n")
                print(f"M{next_id:03d} {file}:{number}\n  old: {text.strip()}\n  new: {new.strip()}")
                next_id += 1
                added += 1
                break
PYTHON
