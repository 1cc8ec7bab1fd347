#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
DROPPED = os.path.join(ROOT, "dv", "mutants", "dropped.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "verdict"]
PASSED = ("killed", "equivalent (eqy)", "waived")
MAX_WAIVED = 2
STEP_SECONDS = 1800  # wall clock per build, run or proof; running out is no kill

# A row builds its bench from scratch for one run, so the C++ is compiled
# through the coverage builds' launcher (-O1, and -O0 for the cold half)
# instead of at the benches' own -O2, which takes several times longer.
SIM_FLAGS = "--assert -Wall --x-assign unique --x-initial unique -O2 --build-jobs 2"
COMPILER = os.path.join(ROOT, "dv", "coverage", "compile.sh")

# Rows start longest first, so that no long row is left to run alone at the
# end: the eqy proofs, then the benches that build twice or build largest.
BENCH_ORDER = ["dv/unit/vec", "dv/unit/gemm", "dv/unit/cp", "dv/unit/dma", "dv/unit/spad",
               "dv/unit/opt"]

UNITS = {
    "spad": "rtl/spad",
    "cp": "rtl/cp",
    "tvt": "rtl/tvt",
    "dma": "rtl/dma",
    "gemm": "rtl/gemm",
    "vec": "rtl/vec",
    "opt": "rtl/opt",
}

UNIT_TESTS = {
    "spad": "dv/unit/spad",
    "cp": "dv/unit/cp",
    "tvt": "dv/unit/dma",
    "dma": "dv/unit/dma",
    "gemm": "dv/unit/gemm",
    "vec": "dv/unit/vec",
    "opt": "dv/unit/opt",
}

# Fixed operator list, tried in this order on the drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=[\w\)\]]) \+ (?=[\w\(])", " - "),
    (r"(?<=[\w\)\]]) - (?=[\w\(])", " + "),
    (r">=", ">"),
    (r"(?<![<>=!]) < (?!=)", " <= "),
    (r"(?<![<>=!-]) > (?!=)", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\bif \((.*)\)", r"if (!(\1))"),
    (r"(?<![\w'])1(?![\w'])", "2"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|stop|done|grant|busy|pending|count|full|empty|"
    r"last|first|head|tail|wait|issue|abort|commit|start|next)\w*", re.IGNORECASE)
# Reset branches, loop headers and declarations are left out: a fault there
# stops the whole unit or does not build, and says nothing about the tests.
SKIP = re.compile(r"^\s*(//|import|module|endmodule|localparam|parameter|typedef|"
                  r"input|output|logic|end\b|else\b|begin\b|assign\s+unused|`|"
                  r"for\s*\(|if\s*\(!rst_n\)|always)")


def logic_lines(path):
    """Yield (line number, text) of lines that can carry a mutant."""
    in_block_comment = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if in_block_comment:
                in_block_comment = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                in_block_comment = "*/" not in stripped
                continue
            if not stripped or SKIP.match(stripped):
                continue
            code = stripped.split("//")[0]
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                yield number, text.rstrip("\n")


def mutate(text):
    """Apply the first operator that matches code outside strings and comments."""
    code, sep, comment = text.partition("//")
    parts = re.split(r'("(?:[^"\\]|\\.)*")', code)
    for pattern, replacement in OPERATORS:
        for index in range(0, len(parts), 2):
            if re.search(pattern, parts[index]):
                parts[index] = re.sub(pattern, replacement, parts[index], count=1)
                return "".join(parts) + sep + comment
    return None


def read_table(path=TABLE):
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return [{field: row.get(field) or "" for field in FIELDS}
            for row in csv.DictReader(rows, delimiter="\t", quoting=csv.QUOTE_NONE)]


def write_table(rows, path=TABLE, note=None):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", encoding="utf-8", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault planted in a copy\n")
        handle.write("# of the tree to show that the named test catches it. None is in the RTL.\n")
        if note:
            handle.write(f"# {note}\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, quotechar=None)
        writer.writeheader()
        writer.writerows(rows)


def write_dropped(rows):
    write_table(rows, DROPPED, "These rows left the table. Their ids and lines are not drawn again.")


def shuffled(items, seed):
    """Shuffle with shuf, fed a fixed random source so a draw is repeatable."""
    with tempfile.NamedTemporaryFile(suffix=".random") as source:
        state = seed
        for _ in range(1 << 16):
            state = (state * 6364136223846793005 + 1442695040888963407) & ((1 << 64) - 1)
            source.write((state >> 56).to_bytes(1, "little"))
        source.flush()
        result = subprocess.run(["shuf", "--random-source", source.name],
                                input="\n".join(items) + "\n", capture_output=True,
                                text=True, check=True)
    return result.stdout.splitlines()


def draw(args):
    rows = read_table()
    dropped = read_table(DROPPED)
    taken = {(row["file"], row["line"]) for row in rows + dropped}
    pools = {"control": [], "data": []}
    for unit in args.units:
        folder = os.path.join(ROOT, UNITS[unit])
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            rel = os.path.relpath(os.path.join(folder, name), ROOT)
            for number, text in logic_lines(os.path.join(ROOT, rel)):
                if (rel, str(number)) in taken:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append(f"{unit}\t{rel}\t{number}")

    # Top up so that half of the table, new rows included, is control logic.
    total = len(rows) + args.count
    have = sum(1 for row in rows if row["kind"] == "control")
    control = min(max(total // 2 - have, 0), args.count)
    wants = {"control": control, "data": args.count - control}

    added = []
    next_id = max([int(row["id"]) for row in rows + dropped] or [0]) + 1
    for kind in ("control", "data"):
        want = wants[kind]
        for entry in shuffled(pools[kind], args.seed + len(kind)):
            if want == 0:
                break
            unit, rel, number = entry.split("\t")
            with open(os.path.join(ROOT, rel), encoding="utf-8") as handle:
                old = handle.read().splitlines()[int(number) - 1]
            new = mutate(old)
            if new is None or new == old:
                continue
            added.append({"id": str(next_id), "unit": unit, "kind": kind, "file": rel,
                          "line": number, "old": old.strip(), "new": new.strip(),
                          "test": UNIT_TESTS[unit], "verdict": ""})
            next_id += 1
            want -= 1
    write_table(rows + added)
    print(f"mutants: drew {len(added)} rows into {os.path.relpath(TABLE, ROOT)}")


def drop(args):
    rows = read_table()
    leaving = [row for row in rows if row["id"] in args.ids]
    if len(leaving) != len(set(args.ids)):
        sys.exit("mutants: an id to drop is not in the table")
    for row in leaving:
        row["verdict"] = args.reason
    write_table([row for row in rows if row not in leaving])
    write_dropped(read_table(DROPPED) + leaving)
    print(f"mutants: {len(leaving)} rows left the table ({args.reason})")


def renumber(args):
    """A row whose old text moved to exactly one other line follows it."""
    rows = read_table(TABLE)
    moved = 0
    for row in rows:
        with open(os.path.join(ROOT, row["file"]), encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            continue
        hits = [number + 1 for number, line in enumerate(lines) if line.strip() == row["old"]]
        if len(hits) == 1:
            print(f"mutant {row['id']:>3} {row['file']}: line {row['line']} -> {hits[0]}")
            row["line"] = str(hits[0])
            moved += 1
        else:
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']}: text found on {len(hits)} lines")
    write_table(rows)
    print(f"mutants: {moved} rows renumbered")


def apply_row(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


def step(command, log, cwd=None):
    """Run one step, or return None if it ran out of wall-clock time."""
    # The top Makefile exports SNR_ROOT and hands its command-line variables
    # down in MAKEFLAGS. Either would send the unit build back to the RTL.
    env = {name: value for name, value in os.environ.items()
           if name not in ("SNR_ROOT", "MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    log.write(f"$ {' '.join(command)}\n")
    log.flush()
    start = time.monotonic()
    with subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                          start_new_session=True) as process:
        try:
            status = process.wait(timeout=STEP_SECONDS)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    log.write(f"step took {time.monotonic() - start:.0f} s\n")
    return status


def unit_test(row, tree, log):
    test_dir = os.path.join(tree, row["test"])
    flags = os.environ.get("VERILATOR_SIM_FLAGS", SIM_FLAGS)
    make = ["make", "-C", test_dir, f"SNR_ROOT={tree}", f"BUILD_DIR={tree}/build/test",
            f"VERILATOR_SIM_FLAGS={flags} -MAKEFLAGS OBJCACHE={COMPILER}"]
    built = step(make + ["build"], log)
    if built is None:
        return "timed out"
    if built != 0:
        return "does not build"
    ran = step(make + ["run"], log)
    if ran is None:
        return "timed out"
    return "killed" if ran != 0 else "survived"


def eqy_proof(row, tree, log):
    """Gold is the tree as it stands, gate the mutated copy."""
    os.symlink(ROOT, os.path.join(tree, "gold"))
    os.symlink(tree, os.path.join(tree, "gate"))
    proved = step(["eqy", "-f", "-d", "eqy", os.path.join(ROOT, row["test"])], log, cwd=tree)
    if proved is None:
        return "timed out"
    return "equivalent (eqy)" if proved == 0 else "not proved"


def run_row(row, files, build):
    tree = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(tree, ignore_errors=True)
    for rel in files:
        if os.path.isfile(os.path.join(ROOT, rel)):
            os.makedirs(os.path.dirname(os.path.join(tree, rel)), exist_ok=True)
            shutil.copy2(os.path.join(ROOT, rel), os.path.join(tree, rel))
    if not apply_row(row, tree):
        return "line gone"
    check = eqy_proof if row["test"].endswith(".eqy") else unit_test
    with open(os.path.join(build, f"m{row['id']}.log"), "w", encoding="utf-8") as log:
        try:
            verdict = check(row, tree, log)
        except OSError as error:
            log.write(f"{error}\n")
            verdict = "cannot run"
    if verdict in PASSED:
        shutil.rmtree(tree, ignore_errors=True)
    return verdict


def start_order(row):
    if row["test"].endswith(".eqy"):
        return -1
    if row["test"] in BENCH_ORDER:
        return BENCH_ORDER.index(row["test"])
    return len(BENCH_ORDER)


def timed_row(row, files, build):
    start = time.monotonic()
    verdict = run_row(row, files, build)
    return verdict, time.monotonic() - start


def run(args):
    rows = read_table()
    unknown = set(args.units) - set(UNITS)
    if unknown:
        sys.exit(f"mutants: unknown units: {' '.join(sorted(unknown))}")
    selected = [row for row in rows if row["unit"] in args.units
                and (not args.ids or row["id"] in args.ids)]
    if not selected:
        sys.exit("mutants: no row selected")
    files = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                           cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
    os.makedirs(args.build, exist_ok=True)

    # A waived survivor is not run again. Its reason is in the verdict.
    waived = [row for row in rows if row["verdict"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    verdicts = {row["id"]: "waived" for row in selected if row in waived}
    for row in selected:
        if row in waived:
            print(f"mutant {row['id']:>3} {row['unit']:<5} {row['file']}:{row['line']}: "
                  f"{row['verdict']}", flush=True)
    to_run = sorted((row for row in selected if row not in waived), key=start_order)
    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(timed_row, row, files, args.build): row for row in to_run}
        for future in as_completed(futures):
            row = futures[future]
            verdicts[row["id"]], seconds = future.result()
            print(f"mutant {row['id']:>3} {row['unit']:<5} {row['file']}:{row['line']}: "
                  f"{verdicts[row['id']]} ({seconds:.0f} s)", flush=True)
    print(f"mutants: {len(to_run)} rows ran in {time.monotonic() - started:.0f} s "
          f"with {args.jobs} at a time", flush=True)

    if args.record:
        for row in rows:
            if row not in waived:
                row["verdict"] = verdicts.get(row["id"], row["verdict"])
        write_table(rows)
    passed = sum(1 for verdict in verdicts.values() if verdict in PASSED)
    print(f"mutants: {passed} passed, {len(verdicts) - passed} failed")
    return 0 if passed == len(verdicts) else 1


def main():
    parser = argparse.ArgumentParser(description="Draw, drop and run the rows of the mutant table.")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--units", nargs="+", default=sorted(UNITS))
    drop_parser = sub.add_parser("drop")
    drop_parser.add_argument("ids", nargs="+")
    drop_parser.add_argument("--reason", required=True, choices=["does not build", "line gone"])
    sub.add_parser("renumber")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    run_parser.add_argument("--units", nargs="+", default=sorted(UNITS))
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--record", action="store_true",
                            help="write each verdict into the table")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "drop":
        drop(args)
        return 0
    if args.command == "renumber":
        renumber(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
