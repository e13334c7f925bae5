#!/usr/bin/env python3
# =============================================================================
# coverage_check.py : merge coverage data and check the sign-off figures
# =============================================================================
# usage: coverage_check.py OUT_DIR EXCLUSIONS DATA_FILE...
import glob
import os
import re
import subprocess
import sys

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

out_dir, exclusions_path, data_files = sys.argv[1], sys.argv[2], sys.argv[3:]
errors = []

# -----------------------------------------------------------------------------
# Merge and annotate
# -----------------------------------------------------------------------------
missing = [path for path in data_files if not os.path.isfile(path)]
for path in missing:
    errors.append(f"missing coverage data: {path}")
if not data_files or missing:
    for error in errors or ["no coverage data given"]:
        print("ERROR " + error)
    sys.exit(1)

merged = os.path.join(out_dir, "merged.dat")
subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True)
subprocess.run(["verilator_coverage", "--write-info", os.path.join(out_dir, "merged.info"), merged], check=True)
subprocess.run(["verilator_coverage", "--annotate", os.path.join(out_dir, "annotate"), "--annotate-min", "1", merged],
               check=True, stdout=subprocess.DEVNULL)

# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
# Each row is a file, the exact text of the first excluded line, the number of
# lines and the reason. The text must name exactly one line, so a stale row
# fails. Every point placed on an excluded line is dropped, and with it every
# line that only such points span.
excluded = set()
exclusion_text = set()
with open(exclusions_path) as table:
    for number, row in enumerate(table, 1):
        if row.startswith("#") or not row.strip():
            continue
        fields = row.rstrip("\n").split("\t")
        if len(fields) != 4 or not fields[2].isdigit() or not fields[3].strip():
            errors.append(f"{exclusions_path}:{number}: expected file, line text, line count and reason")
            continue
        path, text, count, _ = fields
        lines = [n for n, line in enumerate(open(path), 1) if line.strip() == text.strip()] if os.path.isfile(path) else []
        if len(lines) != 1:
            errors.append(f"{exclusions_path}:{number}: '{text}' found {len(lines)} times in {path}")
            continue
        excluded.update((path, lines[0] + offset) for offset in range(int(count)))
        exclusion_text.add((path, text.strip()))

for path in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
    for number, line in enumerate(open(path), 1):
        if "coverage_off" in line and (path, line.strip()) not in exclusion_text:
            errors.append(f"{path}:{number}: coverage_off without a row in {exclusions_path}")

# -----------------------------------------------------------------------------
# Points
# -----------------------------------------------------------------------------
# Instances and parameter sets of one source point are merged, so a point
# counts as hit when any instance in any run hit it.
record = re.compile(r"^C '(.*)' (\d+)$")
points = {}
with open(merged, errors="replace") as data:
    for number, line in enumerate(data, 1):
        line = line.rstrip("\n")
        match = record.match(line)
        if not match:
            if number > 1 or not line.startswith("# SystemC::Coverage"):
                errors.append(f"{merged}:{number}: unparsed line: {line[:80]}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if not {"f", "l", "t"} <= fields.keys():
            errors.append(f"{merged}:{number}: point without file, line or type")
            continue
        key = (fields["t"], fields["f"], int(fields["l"]), fields.get("n"), fields.get("o"), fields.get("S", ""))
        points[key] = points.get(key, 0) + int(match.group(2))


def shipped(path):
    return path.startswith("rtl/") and not path.endswith("_checker.sv")


def unit_of(path):
    return path.split("/")[1]


lines = {}
branches = {}
covers = {}
for (kind, path, line, column, comment, spans), count in points.items():
    # a line is one that some block or branch body spans
    if kind in ("line", "branch") and shipped(path) and (path, line) not in excluded:
        for span in filter(None, spans.split(",")):
            low, _, high = span.partition("-")
            for number in range(int(low), int(high or low) + 1):
                if (path, number) not in excluded:
                    lines[(path, number)] = max(lines.get((path, number), 0), count)
    if kind == "branch" and shipped(path) and (path, line) not in excluded:
        branches[(path, line, column, comment)] = count
    elif kind == "user":
        covers[(path, line, comment)] = covers.get((path, line, comment), 0) + count
    elif kind not in ("line", "branch"):
        errors.append(f"unexpected coverage type {kind} in {path}")

# -----------------------------------------------------------------------------
# Figures per unit
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


units = sorted({unit_of(key[0]) for key in list(lines) + list(branches)})
print(f"{'unit':10} {'lines':>15} {'%':>6}   {'branches':>15} {'%':>6}")
for unit in units + ["all"]:
    line_counts = [count for key, count in lines.items() if unit in ("all", unit_of(key[0]))]
    branch_counts = [count for key, count in branches.items() if unit in ("all", unit_of(key[0]))]
    line_hit = sum(1 for count in line_counts if count)
    branch_hit = sum(1 for count in branch_counts if count)
    print(f"{unit:10} {line_hit:>7} / {len(line_counts):<5} {percent(line_hit, len(line_counts)):6.1f}   "
          f"{branch_hit:>7} / {len(branch_counts):<5} {percent(branch_hit, len(branch_counts)):6.1f}")

with open(os.path.join(out_dir, "uncovered.txt"), "w") as listing:
    for path, number in sorted(key for key, count in lines.items() if not count):
        listing.write(f"line   {path}:{number}\n")
    for path, number, _, comment in sorted(key for key, count in branches.items() if not count):
        listing.write(f"branch {path}:{number} {comment}\n")

line_rate = percent(sum(1 for count in lines.values() if count), len(lines))
branch_rate = percent(sum(1 for count in branches.values() if count), len(branches))
if line_rate < LINE_GOAL:
    errors.append(f"line coverage {line_rate:.1f} % is below {LINE_GOAL} %")
if branch_rate < BRANCH_GOAL:
    errors.append(f"branch coverage {branch_rate:.1f} % is below {BRANCH_GOAL} %")

# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
# Every cover property written under dv/cover must appear in the data.
for path in sorted(glob.glob("dv/cover/*.sv")):
    for number, line in enumerate(open(path), 1):
        label = re.match(r"\s*(\w+)\s*:\s*cover property", line)
        if label and (path, number, label.group(1)) not in covers:
            errors.append(f"{path}:{number}: cover point {label.group(1)} is in no build")

for (path, line, name), count in sorted(covers.items()):
    print(f"cover {name:32} {count:>9}  {path}:{line}")
    if count == 0:
        errors.append(f"cover point {name} ({path}:{line}) never hit")
covers_hit = sum(1 for count in covers.values() if count)
print(f"cover points: {covers_hit} of {len(covers)} hit")

for error in errors:
    print("ERROR " + error)
print(f"coverage: lines {line_rate:.1f} %, branches {branch_rate:.1f} %, cover points {covers_hit}/{len(covers)}: "
      + ("PASS" if not errors else "FAIL"))
sys.exit(1 if errors else 0)
