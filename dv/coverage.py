#!/usr/bin/env python3
# RTL line, branch and functional coverage

import collections
import glob
import os
import re
import subprocess
import sys

LIMIT = 90.0
KNOWN = "dv/known_failures.txt"
WAIVERS = "dv/coverage_waivers.txt"
# Each block: name, RTL folder, checker folder and test plan
BLOCKS = [
    ("cache", "rtl", "rtl/chk", "doc/test_plan.rst"),
    ("reduction engine", "rtl/reduce", "rtl/reduce/chk", "doc/reduce_test_plan.rst"),
    ("congestion-control engine", "rtl/cc", "rtl/cc/chk", "doc/cc_test_plan.rst"),
]
CHECKERS = [block[2] for block in BLOCKS]
POINT_NAME = re.compile(r"c_\w+$")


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
env = dict(os.environ, VLT_EXTRA="--coverage-line --coverage-user")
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

# Read a coverage database: every line is a comment or one point
def read_points(path):
    points = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", text)
            if not match:
                fail(f"cannot parse {path}:{number}: {text.strip()}")
            try:
                point = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:])
            except ValueError:
                fail(f"cannot parse {path}:{number}: {text.strip()}")
            if not {"f", "l", "t"} <= point.keys():
                fail(f"{path}:{number} lacks a file, line or type")
            points.append((point, int(match[2])))
    return points


# Name a cover property by its checker module and label. Verilator writes one
# as type user, with page v_user/MODULE and the statement label in field o;
# generate-loop copies and instances share one line of the merged database.
def cover_name(point, path):
    page = point.get("page", "")
    label = point.get("o", "")
    if not page.startswith("v_user/") or not POINT_NAME.match(label):
        fail(f"{path}: cover at {point['f']}:{point['l']} has no c_ label ({label!r})")
    # Verilator names a parameterized copy of a module with a suffix after "__"
    return re.sub(r"__.*$", "", page[len("v_user/"):]), label


# Sum every point over its instances
counts = collections.Counter()
covers = collections.Counter()
for point, count in read_points(merged):
    kind = point["t"]
    if kind == "user":
        if os.path.dirname(point["f"]) not in CHECKERS:
            fail(f"cover point outside {' and '.join(CHECKERS)}: {point['f']}:{point['l']}")
        covers[cover_name(point, merged)] += count
    elif kind in ("line", "branch"):
        key = (point["f"], int(point["l"]), point["n"], kind, point.get("o", ""))
        counts[key] += count
    else:
        fail(f"{merged}: unknown point type {kind!r} at {point['f']}:{point['l']}")
for name, ranges in waived.items():
    if not any(os.path.dirname(name) == block[1] for block in BLOCKS):
        fail(f"waiver of {name}, which is in no block's RTL folder")

# Name the tests that hit each point
hit_by = collections.defaultdict(list)
for path in sorted(files):
    test = os.path.basename(path)[:-len(".dat")]
    for point, count in read_points(path):
        if point["t"] == "user" and count:
            hit_by[cover_name(point, path)[1]].append(test)


# Report and judge one block: its RTL lines and branches, then its cover points
def judge_block(block, rtl_dir, checkers, plan):
    tag = block.replace(" ", "_")
    sources = sorted(glob.glob(os.path.join(rtl_dir, "*.sv")))
    table = {name: {"line": [0, 0], "branch": [0, 0], "waived": 0} for name in sources}
    uncovered = []
    for (name, line, _, kind, what), count in sorted(counts.items()):
        if name not in table:
            continue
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
        for first, last, used in waived.get(name, []):
            if not used:
                fail(f"waiver {name} {first}-{last} matches no point")

    # Report per file and in total
    total = {"line": [0, 0], "branch": [0, 0]}
    lines = [f"{'File':36} {'Lines':>19} {'Branches':>19} {'Waived':>7}"]
    for name in sources:
        row = table[name]
        for kind in total:
            total[kind] = [a + b for a, b in zip(total[kind], row[kind])]
        lines.append(f"{name:36} {share(*row['line'])} {share(*row['branch'])} {row['waived']:7}")
    lines.append(f"{'Total, ' + block:36} {share(*total['line'])} {share(*total['branch'])}")
    report = "\n".join(lines) + "\n"
    print(report, end="")
    with open(os.path.join(out, f"report_{tag}.txt"), "w") as target:
        target.write(report)
    with open(os.path.join(out, f"uncovered_{tag}.txt"), "w") as target:
        target.write("\n".join(uncovered) + "\n")
    print(f"coverage: {block}: {len(uncovered)} points not covered, listed in "
          f"{out}/uncovered_{tag}.txt")

    # List the cover points of the checkers: label, then cover property
    declared = {}
    for path in sorted(glob.glob(os.path.join(checkers, "*.sv"))):
        text = open(path).read()
        for match in re.finditer(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", text, re.M):
            module = re.findall(r"^module\s+(\w+)", text[:match.start()], re.M)
            if not module:
                fail(f"{path}: cover {match[1]} outside a module")
            if match[1] in declared:
                fail(f"cover point {match[1]} is declared twice")
            declared[match[1]] = module[-1]
        labelled = re.findall(r"\bc_\w+\s*:\s*cover\s+property\b", text)
        if len(re.findall(r"\bcover\s+property\b", text)) != len(labelled):
            fail(f"{path} holds a cover property without a c_ label")
    if not declared:
        fail(f"no cover points found in {checkers}")

    # Every declared point is in the plan, and the plan names no other
    with open(plan) as source:
        planned = set(re.findall(r"``(c_\w+)``", source.read()))
    for name in sorted(set(declared) - planned):
        fail(f"cover point {name} is not named in {plan}")
    for name in sorted(planned - set(declared)):
        fail(f"{plan} names cover point {name}, which no checker declares")
    missing = [name for name in sorted(declared) if (declared[name], name) not in covers]
    for name in missing:
        fail(f"cover point {declared[name]}.{name} is not in {merged}")

    # Report every point with its hits
    lines = [f"{'Point':40} {'Module':24} {'Hits':>10} {'Tests':>6}  First tests"]
    missed = []
    for name in sorted(declared):
        count = covers[(declared[name], name)]
        tests = hit_by.get(name, [])
        lines.append(f"{name:40} {declared[name]:24} {count:10} {len(tests):6}  {' '.join(tests[:4])}")
        if not count:
            missed.append(name)
    report = "\n".join(lines) + "\n"
    print(report, end="")
    with open(os.path.join(out, f"points_{tag}.txt"), "w") as target:
        target.write(report)
    with open(os.path.join(out, f"point_tests_{tag}.txt"), "w") as target:
        for name in sorted(declared):
            target.write(f"{name} {' '.join(hit_by.get(name, []))}\n")
    print(f"coverage: {block}: {len(declared) - len(missed)} of {len(declared)} cover points "
          f"hit, listed in {out}/points_{tag}.txt")

    failed = False
    for kind in total:
        hit, points = total[kind]
        if not points or 100.0 * hit / points < LIMIT:
            print(f"coverage: FAILED: {block}: {kind} coverage is below {LIMIT:.0f}%")
            failed = True
    for name in missed:
        print(f"coverage: FAILED: {block}: cover point {name} was never hit")
        failed = True
    return declared, failed


# Every cover point in the database belongs to one block's checkers
declared_all = {}
failed_any = False
for block in BLOCKS:
    declared, failed = judge_block(*block)
    declared_all.update(declared)
    failed_any = failed_any or failed
for module, name in sorted(covers):
    if declared_all.get(name) != module:
        fail(f"{merged} holds cover {module}.{name}, which no checker declares")
if failed_any:
    sys.exit(1)
print("coverage passed")
