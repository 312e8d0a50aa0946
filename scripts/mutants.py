#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs applied to copies of the tree)."""
import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNITS = ROOT / "dv" / "mutants" / "units.tsv"
SURVIVORS = ROOT / "dv" / "mutants" / "survivors.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[A-Za-z_(])", ""),
    (r"~(?=[A-Za-z_(])", ""),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|last|en|enable|start|done|busy|full|empty|stall|grant|req)\b"
                     r"|_valid|_ready|_state|_last|_en\b|_done|_busy|_full|_empty|_stall|_grant|_req")


def read_units(in_ci_only=False):
    """Return {unit: (rtl files, test node)} from the unit table."""
    units = {}
    for line in UNITS.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        unit, files, test, in_ci = line.split("\t")
        if in_ci_only and in_ci.strip() != "yes":
            continue
        units[unit] = (files.split(), test)
    return units


def candidates(path):
    """Lines of logic that an operator of the list can change."""
    out = []
    for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
        code = text.split("//")[0]
        stripped = code.strip()
        if not stripped or stripped.startswith(("`", "module", "input", "output", "parameter", "localparam")):
            continue
        if any(re.search(pattern, code) for pattern, _ in OPERATORS):
            out.append((number, text))
    return out


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def shuf(items, seed):
    """Order items with coreutils shuf and a fixed random source."""
    source = WORK / f"seed-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    block = hashlib.sha256(str(seed).encode()).digest()
    stream = bytearray()
    while len(stream) < 65536:
        stream += block
        block = hashlib.sha256(block).digest()
    source.write_bytes(bytes(stream))
    data = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=data, capture_output=True,
                            text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def draw(count, seed):
    """Add count rows, half on control lines, spread over the units in turn."""
    units = read_units()
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {}
    for unit, (files, test) in units.items():
        lines = [(unit, path, number, text, test) for path in files for number, text in candidates(path)]
        pools[unit] = shuf(lines, f"{seed}-{unit}")
    added, want_control = [], count // 2
    names = list(units)
    index = 0
    while len(added) < count and any(pools.values()):
        unit = names[index % len(names)]
        index += 1
        need_control = sum(1 for row in added if row["kind"] == "control") < want_control
        need_data = sum(1 for row in added if row["kind"] == "data") < count - want_control
        for position, (unit_name, path, number, text, test) in enumerate(pools[unit]):
            kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
            if (path, str(number)) in taken or (kind == "control" and not need_control) or \
                    (kind == "data" and not need_data):
                continue
            new = mutate(text)
            if new is None:
                continue
            pools[unit].pop(position)
            row = {"id": f"M{len(rows) + len(added) + 1:02d}", "unit": unit_name, "kind": kind, "file": path,
                   "line": str(number), "old": text.strip(), "new": new.strip(), "test": test}
            added.append(row)
            taken.add((path, str(number)))
            break
        else:
            pools[unit] = []
    write_table(rows + added)
    print(f"mutants: drew {len(added)} rows into {TABLE.relative_to(ROOT)}")


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    header = ["# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.",
              "\t".join(COLUMNS)]
    TABLE.write_text("\n".join(header + ["\t".join(row[column] for column in COLUMNS) for row in rows]) + "\n")


def run_one(row):
    """Apply one mutant to a copy of rtl/ and run its test: killed, survived or build error."""
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row, "line gone", ""
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    env = dict(os.environ, NRV_RTL_ROOT=str(work), NRV_BUILD_ROOT=str(work / "sim"), NRV_BUILD_JOBS="2")
    result = subprocess.run([sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-x", "-q", "--tb=line", row["test"]],
                            cwd=ROOT, env=env, capture_output=True, text=True, timeout=1800)
    output = result.stdout + result.stderr
    if re.search(r"NRV_BUILD_FAILED \w+:", output):
        return row, "build error", output
    return row, ("killed" if result.returncode != 0 else "survived"), output


def run(jobs, only_units):
    units = read_units(in_ci_only=True)
    rows = [row for row in read_table() if row["unit"] in units and (not only_units or row["unit"] in only_units)]
    if not rows:
        print("mutants: no rows to run")
        return 1
    killed = broken = 0
    survivors = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome, output in pool.map(run_one, rows):
            print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}", flush=True)
            if outcome == "killed":
                killed += 1
            elif outcome == "survived":
                survivors.append(row["id"])
            else:
                broken += 1
                (WORK / f"{row['id']}.log").write_text(output)
    listed = read_survivors()
    unlisted = [row_id for row_id in survivors if row_id not in listed]
    print(f"mutants: {killed} killed, {len(survivors)} survived, {broken} did not build or lost their line")
    for row_id in survivors:
        print(f"mutants: {row_id} survived, " + (f"listed: {listed[row_id]}" if row_id in listed else "not listed"))
    print(f"{killed} passed, {len(survivors) + broken} failed")
    if broken:
        print("mutants: rows that do not build or lost their line leave the table; see build/mutants/*.log")
    return 0 if not unlisted else 1


def read_survivors():
    """Survivors already listed as known issues, with their reasons."""
    if not SURVIVORS.exists():
        return {}
    out = {}
    for line in SURVIVORS.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            row_id, reason = line.split("\t", 1)
            out[row_id] = reason
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--unit", action="append", default=[])
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed)
        return 0
    return run(args.jobs, args.unit)


if __name__ == "__main__":
    sys.exit(main())
