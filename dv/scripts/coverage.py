#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge test coverage and report RTL and cover points
# ============================================================================
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
OUT = "build/coverage"
TESTS = "build/test"
EXCLUSIONS = "dv/coverage_exclusions.txt"
KNOWN = "dv/known_failures.txt"


def match(pattern, name):
    return re.fullmatch(".*".join(map(re.escape, pattern.split("*"))), name) is not None


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# Run list and data files
root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
os.chdir(root)
listed = subprocess.run(["dv/run_tests.sh", "--list", *sys.argv[1:]], capture_output=True, text=True)
if listed.returncode != 0 or not listed.stdout.strip():
    fail("no runs listed")
runs = [line.split() for line in listed.stdout.splitlines()]
whole_suite = len(sys.argv) == 1

known = set()
if os.path.exists(KNOWN):
    known = {line.split()[0] for line in open(KNOWN) if line.strip() and not line.startswith("#")}

data, missing, skipped = [], [], []
for directory, run in runs:
    name = os.path.basename(directory)
    path = f"{TESTS}/{name}/{run}.dat"
    result = f"{TESTS}/{name}/{run}.log.result"
    failed = os.path.exists(result) and open(result).read().startswith("FAIL")
    if os.path.exists(path):
        data.append(path)
    elif failed and f"{name}/{run}" in known:
        # A run that stops on $fatal writes no coverage file
        skipped.append(f"{name}/{run}")
    else:
        missing.append(f"{name}/{run}")
if missing:
    fail(f"no coverage file for {len(missing)} runs: {' '.join(missing)}")

# Merge
os.makedirs(OUT, exist_ok=True)
merged = f"{OUT}/merged.dat"
if os.path.exists(merged):
    os.remove(merged)
tool = subprocess.run(["verilator_coverage", "--write", merged, *data], capture_output=True, text=True)
if tool.returncode != 0 or not os.path.exists(merged):
    fail(f"verilator_coverage failed: {tool.stdout}{tool.stderr}")


# Database: C '<key><value>...' <count>, fields split by \x01 and \x02
def points(path):
    for line in open(path, encoding="utf-8", errors="replace"):
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rstrip("\n").rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        yield fields, int(count)


# Exclusions: "<file glob> | <source line text, or *> | <reason>", or
# "cover | <bin name glob> | <reason>" (only * is a wildcard)
exclusions = []
for number, line in enumerate(open(EXCLUSIONS), 1):
    if not line.strip() or line.lstrip().startswith("#"):
        continue
    parts = [part.strip() for part in line.split(" | ")]
    if len(parts) != 3 or not all(parts):
        fail(f"{EXCLUSIONS}:{number}: expected '<file> | <text> | <reason>'")
    exclusions.append({"file": parts[0], "text": parts[1], "reason": parts[2], "used": 0})

# A text anchor on a function, task or `ifndef line covers its whole block
BLOCKS = {"function": "endfunction", "task": "endtask", "`ifndef": "`endif", "`ifdef": "`endif"}
source_cache = {}


def source(path):
    if path not in source_cache:
        source_cache[path] = [line.strip() for line in open(path)] if os.path.exists(path) else []
    return source_cache[path]


def anchored(path, number, text):
    lines = source(path)
    for start, line in enumerate(lines, 1):
        if line != text:
            continue
        if start == number:
            return True
        first = line.split()[0] if line else ""
        if first in BLOCKS and start < number:
            for end in range(start, number):
                if lines[end - 1].split()[:1] == [BLOCKS[first]]:
                    break
            else:
                return True
    return False


def excluded(path, number):
    for entry in exclusions:
        if entry["file"] == "cover" or not match(entry["file"], path):
            continue
        if entry["text"] == "*" or anchored(path, number, entry["text"]):
            return entry
    return None


# Code points are merged over instances and runs: a point is hit when any
# instance hit it in any run.
code = {}
bins = {}
ignored = 0
for fields, count in points(merged):
    kind = fields.get("t")
    path = fields.get("f", "")
    if kind in ("line", "branch") and path.startswith("rtl/"):
        key = (path, int(fields["l"]), fields.get("n"), kind, fields.get("o"))
        code[key] = code.get(key, 0) + count
    elif kind == "covergroup" and fields.get("bin_type") in ("ignore", "illegal"):
        ignored += 1
    elif kind == "covergroup":
        group = fields.get("page", "").split("/")[-1].replace("__vlAnonCG_", "")
        name = f"{group}.{fields.get('h', '').split('.', 1)[-1]}"
        bins[name] = bins.get(name, 0) + count

if not code:
    fail("no RTL line or branch points in the coverage data")

# Per unit folder
table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
excluded_points = defaultdict(int)
uncovered = []
for (path, number, _, kind, what), count in sorted(code.items()):
    entry = excluded(path, number)
    if entry:
        entry["used"] += 1
        excluded_points[kind] += 1
        continue
    unit = path.split("/")[1] if path.count("/") > 1 else "."
    for key in (unit, "total"):
        table[key][kind][1] += 1
        table[key][kind][0] += count > 0
    if count == 0:
        uncovered.append(f"{path}:{number} {kind} {what}")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


print(f"Coverage of rtl/ from {len(data)} runs ({len(skipped)} known failing runs wrote no data)")
print(f"{'unit':<10} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
for unit in sorted(key for key in table if key != "total") + ["total"]:
    line_hit, line_total = table[unit]["line"]
    branch_hit, branch_total = table[unit]["branch"]
    print(f"{unit:<10} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):>7.1f}"
          f" {branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):>7.1f}")
total = table["total"]
missed = []
for kind in ("line", "branch"):
    value = percent(*total[kind])
    verdict = "met" if value >= TARGET else "MISSED"
    print(f"{kind} coverage {value:.1f}% against the {TARGET:.0f}% target: {verdict}")
    # A subset of the tests is not held to the target of the whole suite
    if value < TARGET and whole_suite:
        missed.append(f"{kind} coverage {value:.1f}%")
print(f"excluded: {excluded_points['line']} line and {excluded_points['branch']} branch points")
for run in skipped:
    print(f"no data: {run} (known failure)")

# Cover points of the test plan, bin by bin
for entry in exclusions:
    if entry["file"] == "cover":
        for name in bins:
            if match(entry["text"], name):
                entry["used"] += 1
counted = {name: count for name, count in bins.items()
           if not any(e["file"] == "cover" and match(e["text"], name) for e in exclusions)}
top_level = any(directory.startswith("dv/top/") for directory, _ in runs)
if not counted and top_level:
    fail("no cover points in the coverage data of the top-level runs")
hit = sum(count > 0 for count in counted.values())
if not top_level:
    print("cover points: no top-level run selected")
if top_level:
    print(f"cover points: {hit} of {len(counted)} bins hit, {len(bins) - len(counted)} excluded,"
          f" {ignored} ignore or illegal bins not counted")
groups = defaultdict(lambda: [0, 0])
for name, count in counted.items():
    groups[name.split(".")[0]][0] += count > 0
    groups[name.split(".")[0]][1] += 1
for group, (group_hit, group_total) in sorted(groups.items()):
    print(f"  {group:<16} {group_hit:>4}/{group_total:<4}")

for entry in exclusions:
    if entry["used"] == 0 and (top_level or entry["file"] != "cover"):
        print(f"warning: exclusion matches nothing: {entry['file']} | {entry['text']}")

# Unhit bins, each failing unless it is a known failure
for name, count in sorted(counted.items()):
    if count > 0:
        continue
    if f"cover/{name}" in known:
        print(f"unhit bin {name} (known failure)")
    else:
        print(f"unhit bin {name}")
        missed.append(f"bin {name} not hit")

# Lists for inspection
with open(f"{OUT}/uncovered.txt", "w") as out:
    out.write("\n".join(uncovered) + "\n")
with open(f"{OUT}/cover_bins.txt", "w") as out:
    for name, count in sorted(bins.items()):
        out.write(f"{count:>10} {name}\n")
print(f"uncovered points in {OUT}/uncovered.txt, cover bins in {OUT}/cover_bins.txt")

# Verdict
if missed:
    fail(f"{len(missed)} misses: {', '.join(missed)}")
print("coverage: every target met")
