#!/usr/bin/env python3
"""RTL line and branch coverage."""
import argparse
import os
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SIM = Path(os.environ.get("NRV_BUILD_ROOT", ROOT / "build" / "sim"))
RTL_ROOT = Path(os.environ.get("NRV_RTL_ROOT", ROOT))
OUT = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
TARGET = 90.0
BUILD_LISTS = ["rtl/lookaside.f", "rtl/inline.f"]

# The full-width builds take 10 to 25 minutes each to compile with coverage, so they are left out
SKIPPED = [
    ("dv/tests/dec_core/test_dec_core.py::test_dec_core_lanes384", "decoder core at 384 lanes"),
    ("dv/tests/dec_core_perf/test_dec_core_perf.py::test_dec_core_perf_384", "core throughput at 384 lanes"),
    ("dv/tests/inline/test_inline.py::test_inline_multi_block", "inline top at 384 lanes"),
    ("dv/tests/top/test_top.py::test_top_lanes384", "lookaside top at 384 lanes"),
]
# The model tests exercise no RTL
IGNORED = ["dv/tests/model"]


def log(message):
    print(f"coverage: {message}", flush=True)


def rtl_sources():
    """Return the RTL files of the shipped builds, relative to the tree."""
    files = set()

    def read(name):
        for line in (RTL_ROOT / name).read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line or line.startswith("+incdir+"):
                continue
            if line.startswith("-f "):
                read(line[3:].strip())
            elif line.startswith("rtl/") and not line.startswith("rtl/sva/"):
                files.add(line)

    for name in BUILD_LISTS:
        read(name)
    return sorted(files)


def relative(path):
    path = Path(path).resolve()
    for base in (RTL_ROOT.resolve(), ROOT):
        if path.is_relative_to(base):
            return path.relative_to(base).as_posix()
    return path.as_posix()


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.strip().partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions():
    """Return {file: set of lines}; every row needs a file, a line range and a reason."""
    excluded = defaultdict(set)
    errors = []
    for number, row in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not row.strip() or row.startswith("#") or row.startswith("file\t"):
            continue
        fields = row.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            errors.append(f"{EXCLUSIONS.name} line {number}: needs file, lines and reason")
            continue
        name, lines, _ = (field.strip() for field in fields)
        if not (RTL_ROOT / name).is_file():
            errors.append(f"{EXCLUSIONS.name} line {number}: no file {name}")
            continue
        try:
            excluded[name] |= parse_lines(lines)
        except ValueError:
            errors.append(f"{EXCLUSIONS.name} line {number}: bad line range {lines}")
    return excluded, errors


def run_tests(jobs):
    """Run the simulation tests with coverage builds; return the pytest exit code."""
    for stale in SIM.glob("*_cov/coverage_*.dat"):
        stale.unlink()
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-n", str(jobs), "--dist", "loadfile",
               "-rfE", str(ROOT / "dv" / "tests")]
    command += [f"--ignore={ROOT / path}" for path in IGNORED]
    command += [f"--deselect={node}" for node, _ in SKIPPED]
    env = dict(os.environ, NRV_COVERAGE="1", NRV_BUILD_JOBS=os.environ.get("NRV_BUILD_JOBS", "2"), TMPDIR="/tmp")
    log(f"running tests on {jobs} workers")
    started = time.time()
    code = subprocess.call(command, cwd=ROOT, env=env)
    log(f"tests finished in {(time.time() - started) / 60:.1f} min with pytest exit code {code}")
    return code


def merge(data_files):
    """Merge the data files and return the lcov records of the merged set."""
    OUT.mkdir(parents=True, exist_ok=True)
    merged = OUT / "merged.dat"
    info = OUT / "merged.info"
    log(f"merging {len(data_files)} data files")
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"), "--annotate-min", "1", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    return merged, info


def read_records(info, merged):
    """Return {file: (line hits, branch hits)}, each summed over instances and builds."""
    records = defaultdict(lambda: (defaultdict(int), defaultdict(int)))
    for row in info.read_text().splitlines():
        if row.startswith("SF:"):
            current = records[relative(row[3:])]
        elif row.startswith("DA:"):
            line, hits = row[3:].split(",")[:2]
            current[0][int(line)] += int(hits)

    # Take branches from the data file because the lcov file repeats them per instance
    for row in merged.read_text(errors="replace").splitlines():
        if not row.startswith("C '"):
            continue
        key, count = row[3:].rsplit("' ", 1)
        fields = dict(field.split("\x02", 1) for field in key.split("\x01") if "\x02" in field)
        if fields.get("t") != "branch":
            continue
        point = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
        records[relative(fields["f"])][1][point] += int(count)
    return records


def uncovered_runs(line_hits):
    """Return (size, first, last) for every run of consecutive measured lines that were never hit."""
    runs = []
    run = []
    for line in sorted(line_hits) + [None]:
        if line is not None and not line_hits[line]:
            run.append(line)
            continue
        if run:
            runs.append((len(run), run[0], run[-1]))
        run = []
    return runs


def compiled_sources(data_files):
    """Return the files that the coverage builds behind the data files compiled."""
    compiled = set()
    for build in {data_file.parent for data_file in data_files}:
        listing = build / "Vtop__verFiles.dat"
        if not listing.is_file():
            continue
        for row in listing.read_text().splitlines():
            if row.startswith("C "):
                compiled |= {relative(word) for word in row[2:].strip('"').split() if word.endswith((".v", ".sv"))}
    return compiled


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row_text(label, counts):
    line_text = f"{percent(*counts[:2]):6.1f}" if counts[1] else f"{'-':>6}"
    branch_text = f"{percent(*counts[2:]):6.1f}" if counts[3] else f"{'-':>6}"
    return f"{label:40} {counts[0]:6}/{counts[1]:<7} {line_text} {counts[2]:6}/{counts[3]:<7} {branch_text}"


def report(records, excluded, sources, compiled):
    """Print the table per file and per folder; return the total line and branch percentages."""
    rows = []
    for name in sources:
        if name not in records:
            rows.append((name, None))
            continue
        line_hits, branch_hits = records[name]
        skip = excluded.get(name, set())

        # Flag exclusions that no longer match code the tests leave unhit
        stale = sorted(line for line in skip if line_hits.get(line))
        if stale:
            log(f"WARNING {name}: excluded lines were hit, check {EXCLUSIONS.name}: {stale}")
        lines = {line: hits for line, hits in line_hits.items() if line not in skip}
        branches = {key: hits for key, hits in branch_hits.items() if key[0] not in skip}
        rows.append((name, (lines, branches)))

    # Per file
    print(f"\n{'file':40} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6}")
    folders = defaultdict(lambda: [0, 0, 0, 0])
    missing = []
    for name, data in rows:
        if data is None:
            if name in compiled:
                print(f"{name:40} {'no procedural code':>42}")
            else:
                missing.append(name)
                print(f"{name:40} {'not built by any test':>42}")
            continue
        lines, branches = data
        counts = [sum(1 for h in lines.values() if h), len(lines), sum(1 for h in branches.values() if h),
                  len(branches)]
        flag = "" if percent(*counts[:2]) >= TARGET and percent(*counts[2:]) >= TARGET else "  below target"
        print(row_text(name, counts) + flag)
        folder = folders[str(Path(name).parent)]
        for index, value in enumerate(counts):
            folder[index] += value

    # Per folder and total
    print(f"\n{'folder':40} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6}")
    total = [0, 0, 0, 0]
    for folder, counts in sorted(folders.items()):
        print(row_text(folder, counts))
        total = [a + b for a, b in zip(total, counts)]
    print(row_text("total", total))

    # Largest uncovered areas
    areas = []
    for name, data in rows:
        if data is None:
            continue
        areas += [(size, name, first, last) for size, first, last in uncovered_runs(data[0])]
    areas.sort(reverse=True)
    print("\nlargest uncovered areas (lines not hit)")
    for size, name, first, last in areas[:25]:
        print(f"  {name}:{first}-{last}  {size} lines")
    return percent(*total[:2]), percent(*total[2:]), missing


def user_points():
    """Return the hit and total counts of cover properties and covergroup bins."""
    user = OUT / "user.dat"
    subprocess.run(["verilator_coverage", "--filter-type", "user", "--write", str(user), str(OUT / "merged.dat")],
                   check=True)
    counts = [int(row.rsplit(" ", 1)[1]) for row in user.read_text(errors="replace").splitlines()
              if row.startswith("C ")]
    return sum(1 for count in counts if count), len(counts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=4, help="pytest-xdist workers")
    parser.add_argument("--report-only", action="store_true", help="merge the data of the last run without testing")
    args = parser.parse_args()

    failures = []
    excluded, errors = read_exclusions()
    failures += errors

    # Run the tests
    log("left out, too slow to compile with coverage: " + ", ".join(reason for _, reason in SKIPPED))
    if not args.report_only and run_tests(args.jobs) != 0:
        failures.append("some tests failed or did not run")

    # Merge the data
    data_files = sorted(SIM.glob("*_cov/coverage_*.dat"))
    if not data_files:
        failures.append("no coverage data files found")
        for failure in failures:
            log(f"FAIL {failure}")
        return 1
    for data_file in data_files:
        log(f"data {data_file.relative_to(SIM)}")
    merged, info = merge(data_files)

    # Report rtl/ without the checkers
    sources = rtl_sources()
    records = read_records(info, merged)
    line_total, branch_total, missing = report(records, excluded, sources, compiled_sources(data_files))
    failures += [f"{name}: not built by any coverage test" for name in missing]
    excluded_lines = sum(len(lines) for lines in excluded.values())
    log(f"{excluded_lines} lines excluded by {EXCLUSIONS.relative_to(ROOT)}")
    user_hit, user_total = user_points()
    log(f"cover properties and covergroup bins hit: {user_hit} of {user_total}")
    if user_hit < user_total:
        failures.append(f"{user_total - user_hit} cover points never hit")
    log(f"annotated sources in {(OUT / 'annotated').relative_to(ROOT)}")

    # Compare against the target
    for kind, value in (("line", line_total), ("branch", branch_total)):
        verdict = "meets" if value >= TARGET else "is below"
        log(f"{kind} coverage {value:.1f} % {verdict} the {TARGET:.0f} % target")
        if value < TARGET:
            failures.append(f"{kind} coverage below {TARGET:.0f} %")
    for failure in failures:
        log(f"FAIL {failure}")
    log("passed" if not failures else "failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
