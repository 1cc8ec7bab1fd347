#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf from a fixed random source, half of them in
control logic, and appends rows to the mutant table. run: applies each
enabled row to a copy of the tree and runs the row's test there.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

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
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="utf-8") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", encoding="utf-8", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault planted in a copy\n")
        handle.write("# of the tree to show that the named test catches it. None is in the RTL.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffled(items, seed):
    """Shuffle with shuf, fed a fixed random source so a draw is repeatable."""
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        state = seed
        for _ in range(1 << 16):
            state = (state * 6364136223846793005 + 1442695040888963407) & ((1 << 64) - 1)
            handle.write((state >> 56).to_bytes(1, "little"))
    result = subprocess.run(["shuf", "--random-source", source],
                            input="\n".join(items) + "\n", capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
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
    added = []
    next_id = max([int(row["id"]) for row in rows] or [0]) + 1
    for kind in ("control", "data"):
        want = args.count // 2 if kind == "control" else args.count - args.count // 2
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
                          "test": UNIT_TESTS[unit]})
            next_id += 1
            want -= 1
    write_table(rows + added)
    print(f"mutants: drew {len(added)} rows into {os.path.relpath(TABLE, ROOT)}")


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


def run_row(row, files, build):
    tree = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(tree, ignore_errors=True)
    for rel in files:
        os.makedirs(os.path.dirname(os.path.join(tree, rel)), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, rel), os.path.join(tree, rel))
    if not apply_row(row, tree):
        return "line gone"
    log = os.path.join(build, f"m{row['id']}.log")
    test_dir = os.path.join(tree, row["test"])
    with open(log, "w", encoding="utf-8") as handle:
        built = subprocess.run(["make", "-C", test_dir, "build",
                                f"BUILD_DIR={tree}/build/test"],
                               stdout=handle, stderr=subprocess.STDOUT)
        if built.returncode != 0:
            return "does not build"
        ran = subprocess.run(["make", "-C", test_dir, "run",
                              f"BUILD_DIR={tree}/build/test"],
                             stdout=handle, stderr=subprocess.STDOUT)
    shutil.rmtree(tree, ignore_errors=True)
    return "killed" if ran.returncode != 0 else "SURVIVED"


def run(args):
    rows = read_table()
    enabled = set(args.units)
    selected = [row for row in rows if row["unit"] in enabled]
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True,
                           text=True, check=True).stdout.split()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_row(row, files, args.build), selected))
    results = list(zip(selected, verdicts))
    killed = sum(1 for _, verdict in results if verdict == "killed")
    for row, verdict in results:
        print(f"mutant {row['id']:>3} {row['unit']:<5} {row['file']}:{row['line']}: {verdict}")
    bad = [r for r, verdict in results if verdict != "killed"]
    print(f"mutants: {killed} killed of {len(results)} run")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--units", nargs="+", default=sorted(UNITS))
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    run_parser.add_argument("--units", nargs="+", default=sorted(UNITS))
    run_parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    os.makedirs(args.build, exist_ok=True)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
