#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs applied to copies of the tree)."""
import argparse
import hashlib
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNITS = ROOT / "dv" / "mutants" / "units.tsv"
SURVIVORS = ROOT / "dv" / "mutants" / "survivors.tsv"
WORK = Path(os.environ.get("NRV_MUTANT_WORK", ROOT / "build" / "mutants"))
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
MAX_WAIVERS = 2

# Mutant builds count no coverage and build with one make job each, because the rows run side by side. They
# compile at -O1 like the test builds: ccache leaves only the mutated files to compile, and the catching tests
# ran about three times longer at -O0. NRV_MUTANT_WHOLE=1 runs the whole test module of every row.
BUILD_JOBS = 1
CXX_OPT = "-O1"
WHOLE_TESTS = os.environ.get("NRV_MUTANT_WHOLE", "0") == "1"
TIMEOUT = 3600
SLOW_TESTS = ("dec_core", "enc_path", "encoder", "rx_front", "dispatch")

CONTROL = re.compile(r"\b(if|case|valid|ready|state|last|en|enable|start|done|busy|full|empty|stall|grant|req)\b"
                     r"|_valid|_ready|_state|_last|_en\b|_done|_busy|_full|_empty|_stall|_grant|_req")

# Every row of one worker builds in that worker's own slot folder, so that Verilator writes the same source
# paths into its C++ (in assertion messages) for every row and ccache can reuse the objects that the mutated
# line leaves unchanged.
# The base folder makes the paths in the compiler commands relative, so the two slots share the objects that
# hold no source path.
CCACHE_ENV = {"CCACHE_BASEDIR": str(WORK), "CCACHE_NOHASHDIR": "1"}

# Keep every C++ file of a mutant model a compile unit of its own, and compile with GCC, whose objects ccache
# reuses. Verilator otherwise concatenates the model into as many files as build jobs, one here, so that a
# mutated line recompiled the whole model.
VERILATOR_ENV = {"NRV_VERILATOR_ARGS": "--output-groups 0", "NRV_CXX": "g++"}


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


def changed_lines(path, since):
    """Numbers of the lines of path that were added or changed after commit since."""
    diff = subprocess.run(["git", "diff", "--unified=0", since, "--", path], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    if not diff and subprocess.run(["git", "ls-files", "--error-unmatch", path], cwd=ROOT,
                                   capture_output=True).returncode != 0:
        return None
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def candidates(path, since=None):
    """Lines of logic that an operator of the list can change, only those changed after since if given."""
    changed = changed_lines(path, since) if since else None
    out = []
    for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
        if changed is not None and number not in changed:
            continue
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


def draw(count, seed, since=None):
    """Add count rows, half on control lines, spread over the units in turn, on lines changed after since."""
    units = read_units()
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {}
    for unit, (files, test) in units.items():
        lines = [(unit, path, number, text, test) for path in files for number, text in candidates(path, since)]
        pools[unit] = shuf(lines, f"{seed}-{unit}")
    added, want_control = [], count // 2
    last_id = max((int(row["id"][1:]) for row in rows), default=0)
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
            row = {"id": f"M{last_id + len(added) + 1:02d}", "unit": unit_name, "kind": kind, "file": path,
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
              "# A test is a pytest node, followed by the cocotb test that catches the row where one is named.",
              "\t".join(COLUMNS)]
    TABLE.write_text("\n".join(header + ["\t".join(row[column] for column in COLUMNS) for row in rows]) + "\n")


def locate(row, tree=ROOT):
    """Return (file, line) of the row's old text nearest its recorded line, or None when the text is gone.

    A line that moved to another file of the same unit, as when a module is split, is still found.
    """
    files = [row["file"]] + [path for path in read_units().get(row["unit"], ([], ""))[0] if path != row["file"]]
    number = int(row["line"]) - 1
    for path in files:
        target = tree / path
        if not target.is_file():
            continue
        lines = target.read_text().splitlines()
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if matches:
            return path, min(matches, key=lambda index: abs(index - number)) + 1
    return None


def apply(row, work):
    """Copy rtl/ to work and apply the row there; return its (file, line), or None when the text is gone."""
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    found = locate(row, work)
    if found is None:
        return None
    path, number = found
    target = work / path
    lines = target.read_text().splitlines()
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    return found


def run_one(row, slot=0):
    """Apply one mutant to a copy of rtl/ in a worker slot and run its test: killed, survived, build error or
    line gone."""
    work = WORK / f"slot{slot}"
    landed = apply(row, work)
    if landed is None:
        return row, "line gone", f"{row['file']}: no line reads {row['old']!r}\n"
    if landed != (row["file"], int(row["line"])):
        print(f"mutants: {row['id']} found at {landed[0]}:{landed[1]}, table says {row['file']}:{row['line']}",
              flush=True)
    node, case = test_of(row)
    shutil.rmtree(work / "sim", ignore_errors=True)
    # Stop the simulation at the first failing cocotb test, because one failure kills the row
    env = dict(os.environ, NRV_RTL_ROOT=str(work), NRV_BUILD_ROOT=str(work / "sim"), NRV_COVERAGE="0",
               NRV_BUILD_JOBS=str(BUILD_JOBS), NRV_CXX_OPT=CXX_OPT, COCOTB_MAX_FAILURES="1", **CCACHE_ENV,
               **VERILATOR_ENV)
    env.pop("NRV_TESTCASE", None)
    if case and not WHOLE_TESTS:
        env["NRV_TESTCASE"] = case
    print(f"mutants: {row['id']} running {node}" + (f" ({env['NRV_TESTCASE']})" if "NRV_TESTCASE" in env else ""),
          flush=True)

    # Run the test in its own session, so that a time-out also ends the simulator below pytest
    process = subprocess.Popen([sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-x", "-q", "--tb=line", node],
                               cwd=ROOT, env=env, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                               start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return row, f"timed out after {TIMEOUT} s", ""
    output = stdout + stderr
    if re.search(r"NRV_BUILD_FAILED \w+:", output):
        return row, "build error", output
    if process.returncode not in (0, 1):
        return row, "test error", output
    failing = failed_cases(work / "sim")
    cpu = processor_seconds(work / "sim")
    shutil.rmtree(work / "sim", ignore_errors=True)
    if process.returncode != 0:
        return row, "killed" + (f" by {', '.join(failing)}" if failing else "") + cpu, output
    return row, "survived" + cpu, output


def processor_seconds(sim):
    """Build and run processor time that the test recorded, as text for the outcome line."""
    timing = sim / "timing.tsv"
    if not timing.is_file():
        return ""
    total = sum(float(line.split("\t")[3]) for line in timing.read_text().splitlines() if line.count("\t") == 3)
    return f" in {total:.0f} s of processor time"


def test_of(row):
    """Split the test column into the pytest node and the optional cocotb test after it."""
    node, _, case = row["test"].partition(" ")
    return node, case.strip()


def failed_cases(sim):
    """Names of the cocotb tests that failed, from the results files of a mutant run."""
    names = []
    for results in sorted(sim.glob("*/*.results.xml")):
        try:
            tree = ElementTree.parse(results)
        except ElementTree.ParseError:
            continue
        for case in tree.iter("testcase"):
            failure = case.find("failure")
            if failure is None:
                failure = case.find("error")

            # Skip the tests that cocotb marks failed only because the first failure ended the run
            if failure is not None and "RegressionTerminated" not in ElementTree.tostring(failure, encoding="unicode"):
                names.append(f"{case.get('name')} ({float(case.get('time', 0)):.0f} s)")
    return names


def run(jobs, only_units):
    units = read_units(in_ci_only=True)
    rows = [row for row in read_table() if row["unit"] in units and (not only_units or row["unit"] in only_units)]
    if not rows:
        print("mutants: no rows to run")
        return 1
    listed = read_survivors()

    def has_proof(row):
        return listed.get(row["id"], ("", ""))[0].endswith(".eqy")

    # Group the rows by test module, because rows of one module share a model build. A worker keeps to one
    # group while it has rows, so that ccache in its slot folder finds every object that the mutated line
    # leaves unchanged, and it takes a group of its own before it helps with another. The groups with the
    # longest builds start first, and in each group the rows that a proof settles start first.
    def group_of(row):
        return test_of(row)[0].split("::")[0]

    groups = {}
    for row in sorted(rows, key=lambda row: (not has_proof(row), row["id"])):
        groups.setdefault(group_of(row), []).append(row)
    order = sorted(groups, key=lambda name: (not any(word in name for word in SLOW_TESTS), -len(groups[name]), name))
    current = {}
    results = queue.Queue()
    lock = threading.Lock()

    def next_row(slot):
        mine = current.get(slot)
        if mine is None or not groups[mine]:
            taken = {name for other, name in current.items() if other != slot}
            free = [name for name in order if groups[name] and name not in taken]
            busy = sorted((name for name in order if groups[name]), key=lambda name: -len(groups[name]))
            if not free and not busy:
                return None
            mine = current[slot] = (free or busy)[0]
        return groups[mine].pop(0)

    def worker(slot):
        while True:
            with lock:
                row = next_row(slot)
            if row is None:
                return
            try:
                if has_proof(row):
                    # Prove first, because no test can kill an equivalent mutant, and test only when the proof fails
                    passed = prove(row, jobs=1)
                    results.put(("proof", (row, passed)))
                    if passed:
                        results.put(("row", (row, "survived, equivalent by its proof, so its test was not run", "")))
                        continue
                results.put(("row", run_one(row, slot)))
            except Exception as error:  # a crash of one row must still be reported as a failure
                results.put(("row", (row, f"script error: {error}", "")))

    killed = broken = 0
    survivors, proved = [], {}
    print(f"mutants: {len(rows)} rows on {jobs} workers", flush=True)
    threads = [threading.Thread(target=worker, args=(slot,), daemon=True) for slot in range(jobs)]
    for thread in threads:
        thread.start()
    while any(thread.is_alive() for thread in threads) or not results.empty():
        try:
            kind, result = results.get(timeout=1)
        except queue.Empty:
            continue
        if kind == "proof":
            proved[result[0]["id"]] = result[1]
            continue
        row, outcome, output = result
        print(f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}", flush=True)
        if outcome.startswith("killed"):
            killed += 1
        elif outcome.startswith("survived"):
            survivors.append(row["id"])
        else:
            broken += 1
            (WORK / f"{row['id']}.log").write_text(output)
    print(f"mutants: {killed} killed, {len(survivors)} survived, {broken} did not build or run")
    unsettled = settle(survivors, proved)
    print(f"{killed + len(survivors) - len(unsettled)} passed, {len(unsettled) + broken} failed")
    if broken:
        print("mutants: every row must build and run; a row whose line is gone or that does not build leaves "
              f"the table, see {WORK}/*.log")
    return 0 if not unsettled and not broken else 1


def show_locations():
    """Print where every row applies now; fail when the text of a row is gone."""
    gone = 0
    for row in read_table():
        found = locate(row)
        if found is None:
            gone += 1
            print(f"mutants: {row['id']} {row['file']}:{row['line']} line gone: {row['old']}")
        elif found != (row["file"], int(row["line"])):
            print(f"mutants: {row['id']} moved from {row['file']}:{row['line']} to {found[0]}:{found[1]}")
        else:
            print(f"mutants: {row['id']} {row['file']}:{row['line']} in place")
    print(f"mutants: {gone} rows lost their line")
    return 1 if gone else 0


def read_survivors():
    """Return {id: (settlement, reason)}: an eqy proof file under dv/mutants, or waived."""
    if not SURVIVORS.exists():
        return {}
    out = {}
    for line in SURVIVORS.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            row_id, settled, reason = line.split("\t", 2)
            out[row_id] = (settled, reason)
    return out


def prove(row, jobs=2):
    """Run the row's eqy proof between the tree and a mutated copy; return True when it passes."""
    template = ROOT / "dv" / "mutants" / f"{row['id']}.eqy"
    work = WORK / f"{row['id']}_eqy"
    if apply(row, work / "gate") is None:
        print(f"mutants: {row['id']} line gone, no proof")
        return False
    config = work / f"{row['id']}.eqy"
    config.write_text(template.read_text().replace("@GOLD@", str(ROOT)).replace("@GATE@", str(work / "gate")))
    print(f"mutants: {row['id']} proving with eqy", flush=True)
    # Wait for eqy directly, so that its own processor time is known while other rows run beside it
    started = time.monotonic()
    log = work / "eqy.log"
    with log.open("w") as output:
        process = subprocess.Popen(["eqy", "-f", "-j", str(jobs), config.name], cwd=work, stdout=output,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        timer = threading.Timer(TIMEOUT, os.killpg, (process.pid, signal.SIGKILL))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    text = log.read_text()
    passed = returncode == 0 and "Successfully proved designs equivalent" in text
    cost = f" in {time.monotonic() - started:.0f} s, {cpu:.0f} s of processor time"
    print(f"mutants: {row['id']} eqy " + ("proved equivalent" if passed else f"failed, see {work / 'eqy.log'}") + cost,
          flush=True)
    return passed


def settle(survivors, proved=None):
    """Check every survivor against its proof or waiver; return the ids left open.

    proved holds the outcome of proofs already run beside the rows; a survivor without one is proved here.
    """
    proved = proved or {}
    listed = read_survivors()
    rows = {row["id"]: row for row in read_table()}
    waived = [row_id for row_id, (settled, _) in listed.items() if settled == "waived"]
    open_ids = []
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        open_ids += waived
    for row_id in survivors:
        settled, reason = listed.get(row_id, ("", ""))
        if settled == "waived":
            print(f"mutants: {row_id} survived, waived: {reason}")
        elif settled.endswith(".eqy") and (proved[row_id] if row_id in proved else prove(rows[row_id])):
            print(f"mutants: {row_id} survived and is proved equivalent by {settled}")
        else:
            print(f"mutants: {row_id} survived and is neither proved nor waived")
            open_ids.append(row_id)
    return open_ids


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--since", help="draw only on lines added or changed after this commit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    run_parser.add_argument("--unit", action="append", default=[])
    sub.add_parser("locate")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    if args.command == "locate":
        return show_locations()
    if args.command == "prove":
        rows = {row["id"]: row for row in read_table()}
        return 0 if all(prove(rows[row_id]) for row_id in args.ids) else 1
    if args.command == "draw":
        draw(args.count, args.seed, args.since)
        return 0
    return run(args.jobs, args.unit)


if __name__ == "__main__":
    sys.exit(main())
