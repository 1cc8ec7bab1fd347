import collections
import os
import sys

TARGET = 90.0

root, out = sys.argv[1], sys.argv[2]
benches = [b.split()[0] for b in sys.argv[3:]]
results = []


def check(ok, text):
    results.append(ok)
    print(("PASS " if ok else "FAIL ") + text)


def rel(path):
    return os.path.relpath(os.path.realpath(path), root)


def read_rows(name):
    for raw in open(f"{root}/dv/coverage/{name}"):
        if raw.strip() and not raw.startswith("#"):
            yield raw.strip(), [field.strip() for field in raw.split("|")]


# BENCHES
print("bench  status  files  seconds")
for name in benches:
    try:
        _, status, files, seconds = open(f"{out}/{name}.result").read().split()
    except (OSError, ValueError):
        status, files, seconds = "none", "0", "-"
    print(f"{name:6} {status:7} {files:6} {seconds}")
    check(status == "0" and int(files) > 0, f"bench {name} passed and wrote its counts (log {rel(out)}/{name}.log)")

# EXCLUSIONS
# A row names a file, the text of one whole source line and the reason. A
# row that matches no line, or more than one, or gives no reason fails.
excluded = set()
stale = []
for raw, fields in read_rows("exclusions.txt"):
    if len(fields) != 3 or not fields[2]:
        stale.append(raw)
        continue
    path, text, _ = fields
    source = open(f"{root}/{path}").read().splitlines() if os.path.exists(f"{root}/{path}") else []
    hits = [(path, n + 1) for n, line in enumerate(source) if line.strip() == text]
    if len(hits) != 1:
        stale.append(raw)
    excluded.update(hits)
check(not stale, f"exclusions: {len(excluded)} lines, each with a reason and matching one line")
for raw in stale:
    print(f"  no single match or no reason: {raw}")

# LINES AND BRANCHES
# Lines come from the lcov export, which takes the best count over the
# instances of a line. Branch points are summed over instances and benches
# by file, line, column and arm.
lines = {}
branches = collections.defaultdict(int)
covers = collections.defaultdict(int)


def rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/check/")


info = f"{out}/merged.info"
path = ""
for raw in open(info) if os.path.exists(info) else []:
    kind, _, value = raw.strip().partition(":")
    if kind == "SF":
        path = rel(value)
    elif kind == "DA" and rtl(path):
        line, count = value.split(",")[:2]
        if (path, int(line)) not in excluded:
            lines[path, int(line)] = int(count)

# A user point is named by what follows its bound instance in the hierarchy,
# so one statement reached from several benches counts once.
merged = f"{out}/merged.dat"
for raw in open(merged, encoding="latin-1") if os.path.exists(merged) else []:
    if not raw.startswith("C '"):
        continue
    key, count = raw.rstrip().rsplit(" ", 1)
    fields = dict(item.split("\x02", 1) for item in key[3:-1].split("\x01")[1:])
    path = rel(fields["f"])
    if fields["t"] == "branch" and rtl(path) and (path, int(fields["l"])) not in excluded:
        branches[path, int(fields["l"]), fields["n"], fields["o"]] += int(count)
    elif fields["t"] == "user" and path.startswith("rtl/check/"):
        scope = fields["h"].split(".")
        below = max((n for n, part in enumerate(scope) if part.startswith("u_")), default=-1)
        covers[path, ".".join(scope[below + 1:])] += int(count)


def figure(points, unit):
    keys = [key for key in points if unit in ("total", key[0].split("/")[1])]
    hit = sum(1 for key in keys if points[key] > 0)
    return hit, len(keys), 100.0 * hit / len(keys) if keys else 0.0


units = sorted({key[0].split("/")[1] for key in [*lines, *branches]})
print()
print("unit     lines                  branches")
for unit in units + ["total"]:
    line_hit, line_all, line_pct = figure(lines, unit)
    branch_hit, branch_all, branch_pct = figure(branches, unit)
    print(f"{unit:8} {line_hit:6} / {line_all:<6} {line_pct:5.1f}%   {branch_hit:6} / {branch_all:<6} {branch_pct:5.1f}%")
for unit in units + ["total"]:
    _, line_all, line_pct = figure(lines, unit)
    _, branch_all, branch_pct = figure(branches, unit)
    check(line_all > 0 and branch_all > 0 and line_pct >= TARGET and branch_pct >= TARGET,
          f"{unit} lines {line_pct:.1f}% and branches {branch_pct:.1f}% against {TARGET:.0f}%")

sources = {}


def source_line(path, line):
    if path not in sources:
        sources[path] = open(f"{root}/{path}").read().splitlines() if os.path.exists(f"{root}/{path}") else []
    return sources[path][line - 1].strip() if line <= len(sources[path]) else ""


for key in sorted(key for key, count in lines.items() if count == 0):
    print(f"  line not hit: {key[0]}:{key[1]}  {source_line(*key)}")
for key in sorted(key for key, count in branches.items() if count == 0):
    print(f"  branch not hit: {key[0]}:{key[1]} {key[3]}  {source_line(key[0], key[1])}")

# COVER POINTS
verdicts = {}
tb_out = f"{out}/tb/small"
for name in os.listdir(tb_out) if os.path.isdir(tb_out) else []:
    if name.endswith(".verdict"):
        verdicts[name[: -len(".verdict")]] = open(f"{tb_out}/{name}").read().strip()

named = {name: count for (path, name), count in covers.items() if path == "rtl/check/snr_cover.sv"}
# A point of another checker is named <checker>:<point> and may be hit in
# any bench that binds it.
for (path, name), count in covers.items():
    named[f"{os.path.basename(path)[:-len('.sv')]}:{name}"] = count

# The top-level files carry the name of their test, so each cover point of
# the cover module can name the tests that hit it.
hit_by = collections.defaultdict(set)
tb_dat = f"{out}/tb/dat"
for name in sorted(os.listdir(tb_dat)) if os.path.isdir(tb_dat) else []:
    test = name[len("run_"):].rsplit("_", 1)[0]
    for raw in open(f"{tb_dat}/{name}", encoding="latin-1"):
        if "snr_cover.sv" in raw and "\x01t\x02user" in raw and not raw.rstrip().endswith(" 0"):
            hit_by[raw.split("\x01o\x02", 1)[1].split("\x01", 1)[0]].add(test)

print()
for raw, fields in read_rows("cover_points.txt"):
    source, point, needs = fields
    missing = [need for need in needs.split()
               if (verdicts.get(need[5:]) != "PASS" if need.startswith("test:") else named.get(need, 0) == 0)]
    tests = sorted(set().union(*[hit_by[need] for need in needs.split()]))
    shown = f" (missing {' '.join(missing)})" if missing else (f" [{', '.join(tests[:4])}]" if tests else "")
    check(bool(needs) and not missing, f"{source}: {point}{shown}")

unhit = sorted(f"{path} {name}" for (path, name), count in covers.items() if count == 0)
check(bool(covers) and not unhit, f"cover statements in rtl/check: {len(covers) - len(unhit)} of {len(covers)} hit")
for item in unhit:
    print(f"  not hit: {item}")

print(f"{results.count(True)} passed, {results.count(False)} failed")
sys.exit(0 if all(results) else 1)
