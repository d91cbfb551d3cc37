#!/usr/bin/env python3
# RTL line and branch coverage

import collections
import glob
import os
import re
import subprocess
import sys

LIMIT = 90.0
KNOWN = "dv/known_failures.txt"
WAIVERS = "dv/coverage_waivers.txt"


def fail(message):
    print(f"coverage: FAILED: {message}", flush=True)
    sys.exit(1)


def run(command, **options):
    print("coverage: " + " ".join(command), flush=True)
    if subprocess.run(command, **options).returncode != 0:
        fail(f"{command[0]} did not complete")


def share(hit, total):
    return f"{hit:5}/{total:<5} {100.0 * hit / total:5.1f}%" if total else f"{'-':>19}"


if len(sys.argv) < 4:
    fail("usage: dv/coverage.py OUT JOBS LIST...")
out, jobs, test_lists = os.path.abspath(sys.argv[1]), sys.argv[2], sys.argv[3:]
os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
data = os.path.join(out, "data")
os.makedirs(data, exist_ok=True)
for old in glob.glob(os.path.join(data, "*.dat")):
    os.remove(old)

# Read the known failures
with open(KNOWN) as source:
    known = dict(line.strip().partition(" ")[::2] for line in source if line[0] not in "#\n")

# Copy the test lists with a coverage file for every test
tests = []
lists = []
for path in test_lists:
    copy = os.path.join(out, "lists", path.replace("/", "_"))
    os.makedirs(os.path.dirname(copy), exist_ok=True)
    with open(path) as source, open(copy, "w") as target:
        for line in source:
            fields = line.split("#")[0].split()
            if fields:
                tests.append(fields[0])
                fields.append(f"+verilator+coverage+file+{data}/{fields[0]}.dat")
                # Start every flop at zero. The tag pipeline decodes its T2 register even
                # while the stage is empty, so a random start value would count as reached.
                fields.append("+verilator+rand+reset+0")
                # Let a known failure run past its first error so that it writes coverage
                if fields[0] in known:
                    fields.append("+verilator+error+limit+1000")
                target.write(" ".join(fields) + "\n")
    lists.append(copy)

# Build with coverage and run every test
env = dict(os.environ, VLT_EXTRA="--coverage-line")
run(["dv/run_tests.sh", "--no-sim", "--verilator", "--out", os.path.join(out, "run"),
     "--jobs", jobs, "--known", KNOWN] + lists, env=env)

# Accept a missing coverage file only from a known failure
files = []
for name in tests:
    path = os.path.join(data, name + ".dat")
    if os.path.exists(path):
        files.append(path)
    elif name in known:
        print(f"coverage: {name} left out, it cannot finish: {known[name]}")
    else:
        fail(f"{name} wrote no coverage file")
print(f"coverage: {len(files)} of {len(tests)} tests wrote coverage", flush=True)

# Merge and annotate
merged = os.path.join(out, "merged.dat")
run(["verilator_coverage", "--write", merged] + files)
run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"),
     "--annotate-points", "--annotate-min", "1", merged])

# Read the waivers: file, line or first-last, reason
waived = collections.defaultdict(list)
with open(WAIVERS) as source:
    for number, line in enumerate(source, 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)", line)
        if not match or not os.path.exists(match[1]):
            fail(f"{WAIVERS}:{number} cannot be read")
        waived[match[1]].append([int(match[2]), int(match[3] or match[2]), 0])

# Sum every point over its instances
counts = collections.Counter()
with open(merged) as source:
    for line in source:
        match = re.match(r"C '(.*)' (\d+)$", line.strip())
        if not match:
            if line.startswith("C "):
                fail(f"cannot parse {merged}: {line.strip()}")
            continue
        point = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:])
        if os.path.dirname(point["f"]) == "rtl" and point["t"] in ("line", "branch"):
            key = (point["f"], int(point["l"]), point["n"], point["t"], point.get("o", ""))
            counts[key] += int(match[2])

# Count per file, leaving out waived points
sources = sorted(glob.glob("rtl/*.sv"))
table = {name: {"line": [0, 0], "branch": [0, 0], "waived": 0} for name in sources}
uncovered = []
for (name, line, _, kind, what), count in sorted(counts.items()):
    waiver = next((w for w in waived[name] if w[0] <= line <= w[1]), None)
    if waiver:
        waiver[2] += 1
        table[name]["waived"] += 1
        continue
    table[name][kind][1] += 1
    if count:
        table[name][kind][0] += 1
    else:
        uncovered.append(f"{name}:{line} {kind} {what}")
for name in sources:
    row = table[name]
    # Fail on a source that holds code but has no point, because no test built it
    if row["line"][1] + row["waived"] == 0 and re.search(r"\balways", open(name).read()):
        fail(f"{name} holds procedural code but no test reached it")
for name, ranges in waived.items():
    for first, last, used in ranges:
        if not used:
            fail(f"waiver {name} {first}-{last} matches no point")

# Report per file and in total
total = {"line": [0, 0], "branch": [0, 0]}
lines = [f"{'File':28} {'Lines':>19} {'Branches':>19} {'Waived':>7}"]
for name in sources:
    row = table[name]
    for kind in total:
        total[kind] = [a + b for a, b in zip(total[kind], row[kind])]
    lines.append(f"{name:28} {share(*row['line'])} {share(*row['branch'])} {row['waived']:7}")
lines.append(f"{'Total':28} {share(*total['line'])} {share(*total['branch'])}")
report = "\n".join(lines) + "\n"
print(report, end="")
with open(os.path.join(out, "report.txt"), "w") as target:
    target.write(report)
with open(os.path.join(out, "uncovered.txt"), "w") as target:
    target.write("\n".join(uncovered) + "\n")
print(f"coverage: {len(uncovered)} points not covered, listed in {out}/uncovered.txt")
for kind in total:
    hit, points = total[kind]
    if not points or 100.0 * hit / points < LIMIT:
        fail(f"{kind} coverage is below {LIMIT:.0f}%")
print("coverage passed")
