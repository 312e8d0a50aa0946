#!/usr/bin/env python3
"""RTL line, branch and cover-point coverage."""
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SIM = Path(os.environ.get("NRV_BUILD_ROOT", ROOT / "build" / "sim"))
OUT = SIM.parent / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
CHECKERS = ROOT / "rtl" / "sva"
TARGET = 90.0
BUILD_LISTS = ["rtl/lookaside.f", "rtl/inline.f"]
COVER_DECL = re.compile(r"^\s*(cover_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


class ParseError(Exception):
    pass


def log(message):
    print(f"coverage: {message}", flush=True)


def shipped_sources():
    """Return the RTL files of the shipped builds without the checkers."""
    files = set()

    def read(name):
        for line in (ROOT / name).read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line or line.startswith("+incdir+"):
                continue
            if line.startswith("-f "):
                read(line[3:].strip())
            elif not line.startswith("rtl/sva/"):
                files.add(line)

    for name in BUILD_LISTS:
        read(name)
    return sorted(files)


def relative(path):
    path = Path(path)
    try:
        return path.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return path.as_posix()


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.strip().partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions():
    """Return {file: set of lines} and {(checker, cover point): reason}; every row needs a reason."""
    excluded = defaultdict(set)
    waived = {}
    errors = []
    for number, row in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not row.strip() or row.startswith("#") or row.startswith("file\t"):
            continue
        fields = row.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            errors.append(f"{EXCLUSIONS.name} line {number}: needs file, lines and reason")
            continue
        name, lines, reason = (field.strip() for field in fields)
        if not (ROOT / name).is_file():
            errors.append(f"{EXCLUSIONS.name} line {number}: no file {name}")
            continue

        # A checker row names a cover property instead of lines
        if lines.startswith("cover_"):
            if lines not in COVER_DECL.findall((ROOT / name).read_text()):
                errors.append(f"{EXCLUSIONS.name} line {number}: {name} declares no {lines}")
            else:
                waived[(name, lines)] = reason
            continue
        try:
            if lines == "all":
                excluded[name] |= set(range(1, len((ROOT / name).read_text().splitlines()) + 1))
            else:
                excluded[name] |= parse_ranges(lines)
        except ValueError:
            errors.append(f"{EXCLUSIONS.name} line {number}: bad line range {lines}")
    return excluded, waived, errors


def parse_point(row):
    """Split one 'C' row of a Verilator coverage file into its fields and count."""
    match = re.fullmatch(r"C '(.*)' (\d+)", row)
    if not match:
        raise ParseError(row)
    fields = {}
    for item in match.group(1).split("\x01"):
        if not item:
            continue
        key, sep, value = item.partition("\x02")
        if not sep:
            raise ParseError(row)
        fields[key] = value
    if not {"f", "l", "t"} <= fields.keys():
        raise ParseError(row)
    return fields, int(match.group(2))


def read_data(data_files):
    """Sum every point over instances and builds: {(type, file, line, column, name, lines): count}.

    Also return, for every cover property, the set of builds (data folders) in which it was hit.
    """
    points = defaultdict(int)
    hit_in = defaultdict(set)
    for data_file in data_files:
        for number, row in enumerate(data_file.read_text(errors="strict").splitlines(), 1):
            if number == 1 and row.startswith("# SystemC::Coverage"):
                continue
            try:
                fields, count = parse_point(row)
            except ParseError:
                raise ParseError(f"{data_file}:{number}: unparsed line {row[:120]!r}") from None
            key = (fields["t"], relative(fields["f"]), int(fields["l"]), fields.get("n", ""),
                   fields.get("o", ""), fields.get("S", fields["l"]))
            points[key] += count
            if count and fields["t"] == "user":
                hit_in[(key[1], key[4])].add(data_file.parent.name)
    return points, hit_in


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def file_figures(points, excluded):
    """Return {file: [lines hit, lines, branches hit, branches]} after exclusions."""
    line_hits = defaultdict(lambda: defaultdict(int))
    raw_hits = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(dict)
    for (kind, name, line, column, label, span), count in points.items():
        skip = excluded.get(name, set())
        if kind == "line":
            for covered in parse_ranges(span):
                raw_hits[name][covered] += count
                if covered not in skip:
                    line_hits[name][covered] += count
        elif kind == "branch" and line not in skip:
            branches[name][(line, column, label)] = count
        elif kind not in ("line", "branch", "user", "toggle", "expr"):
            raise ParseError(f"unknown point type {kind} in {name}:{line}")
    figures = {}
    for name in set(line_hits) | set(branches):
        lines = line_hits[name]
        taken = branches[name]
        figures[name] = [sum(1 for c in lines.values() if c), len(lines), sum(1 for c in taken.values() if c),
                         len(taken)]
    return figures, line_hits, raw_hits


def declared_covers():
    """Return [(checker file, property name)] for every cover_* property in rtl/sva."""
    covers = []
    for checker in sorted(CHECKERS.glob("*.sv")):
        for name in COVER_DECL.findall(checker.read_text()):
            covers.append((relative(checker), name))
    return covers


def row_text(label, counts):
    line_text = f"{percent(*counts[:2]):6.1f}" if counts[1] else f"{'-':>6}"
    branch_text = f"{percent(*counts[2:]):6.1f}" if counts[3] else f"{'-':>6}"
    return f"{label:44} {counts[0]:6}/{counts[1]:<6} {line_text} {counts[2]:6}/{counts[3]:<6} {branch_text}"


def uncovered(line_hits, name):
    runs, current = [], []
    for line in sorted(line_hits) + [None]:
        if line is not None and not line_hits[line]:
            current.append(line)
            continue
        if current:
            runs.append((len(current), name, current[0], current[-1]))
        current = []
    return runs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, default=SIM, help="folder of the test builds")
    args = parser.parse_args()
    failures = []
    excluded, waived, errors = read_exclusions()
    failures += errors

    # Read the data that make test left in every build
    data_files = sorted(args.data.glob("*/coverage_*.dat"))
    if not data_files:
        log(f"FAIL no coverage data under {relative(args.data)}; run make test first")
        return 1
    log(f"reading {len(data_files)} data files from {len(set(f.parent for f in data_files))} builds")
    try:
        points, hit_in = read_data(data_files)
    except (ParseError, UnicodeDecodeError, ValueError) as error:
        log(f"FAIL {error}")
        return 1

    # Merge into one file for verilator_coverage --annotate
    OUT.mkdir(parents=True, exist_ok=True)
    merged = OUT / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)

    # Lines and branches per file of the shipped builds
    figures, line_hits, raw_hits = file_figures(points, excluded)
    print(f"\n{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    areas = []
    for name in shipped_sources():
        if name not in figures:
            text = (ROOT / name).read_text()
            if set(range(1, len(text.splitlines()) + 1)) <= excluded.get(name, set()):
                print(f"{name:44} {'excluded':>42}")
            elif re.search(r"\balways\b", text):
                failures.append(f"{name}: not measured by any test build")
                print(f"{name:44} {'not measured':>42}")
            else:
                print(f"{name:44} {'no procedural code':>42}")
            continue
        counts = figures[name]
        flag = "" if percent(*counts[:2]) >= TARGET and percent(*counts[2:]) >= TARGET else "  below target"
        print(row_text(name, counts) + flag)
        total = [a + b for a, b in zip(total, counts)]
        areas += uncovered(line_hits[name], name)
        stale = sorted(line for line in excluded.get(name, ()) if raw_hits[name].get(line))
        if stale:
            failures.append(f"{name}: excluded lines {stale} were hit; update {EXCLUSIONS.name}")
    print(row_text("total", total))
    print("\nlargest uncovered runs of lines")
    for size, name, first, last in sorted(areas, reverse=True)[:20]:
        print(f"  {name}:{first}-{last}  {size} lines")

    # Cover properties of the checkers, summed over instances and builds
    counts = defaultdict(int)
    seen = set()
    for (kind, name, _, _, label, _), count in points.items():
        if kind == "user" and label.startswith("cover_"):
            counts[(name, label)] += count
            seen.add((name, label))
    declared = declared_covers()
    print(f"\n{'cover point':72} {'count':>10}  builds")
    wide_only = []
    for checker, name in declared:
        key = (checker, name)
        builds = sorted(hit_in.get(key, ()))
        if key not in seen:
            if key in waived:
                print(f"{checker + ' ' + name:72} {'waived':>10}  not built")
            else:
                failures.append(f"{checker} {name}: not compiled into any test build")
                print(f"{checker + ' ' + name:72} {'not built':>10}")
            continue
        note = " (waived)" if key in waived else ""
        print(f"{checker + ' ' + name:72} {counts[key]:10}  {', '.join(builds)}{note}")
        if builds and all("384" in build for build in builds):
            wide_only.append(name)
        if counts[key] == 0 and key not in waived:
            failures.append(f"{checker} {name}: never hit")
        elif counts[key] and key in waived:
            log(f"{checker} {name} is waived but was hit; the waiver can go")
    hit = sum(1 for key in declared if counts.get(key))
    log(f"{hit} of {len(declared)} cover points hit, {sum(1 for key in declared if key in waived)} waived "
        f"by {relative(EXCLUSIONS)}")
    if wide_only:
        log(f"hit only in 384-lane builds: {', '.join(wide_only)}")
    for (checker, name), reason in sorted(waived.items()):
        log(f"waived {name}: {reason}")

    # Compare with the target
    line_total, branch_total = percent(*total[:2]), percent(*total[2:])
    log(f"{sum(len(lines) for lines in excluded.values())} lines excluded by {relative(EXCLUSIONS)}")
    for kind, value in (("line", line_total), ("branch", branch_total)):
        verdict = "meets" if value >= TARGET else "is below"
        log(f"{kind} coverage {value:.1f} % {verdict} the {TARGET:.0f} % target")
        if value < TARGET:
            failures.append(f"{kind} coverage {value:.1f} % below {TARGET:.0f} %")
    log(f"annotated sources in {relative(OUT / 'annotated')}")
    for failure in failures:
        log(f"FAIL {failure}")
    log("passed" if not failures else "failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
