"""Build and run one cocotb test module on Verilator."""
import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[1]

# A mutant run points NRV_RTL_ROOT at a mutated copy of the tree and builds elsewhere
RTL_ROOT = Path(os.environ.get("NRV_RTL_ROOT", ROOT))
BUILD = Path(os.environ.get("NRV_BUILD_ROOT", ROOT / "build" / "sim"))

# Coverage builds go to <name>_cov so that they never replace a normal build
COVERAGE = os.environ.get("NRV_COVERAGE") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def _rtl(path):
    path = Path(path)
    return RTL_ROOT / path if path.parts and path.parts[0] == "rtl" else ROOT / path


def read_filelist(name):
    """Return the sources and include folders named by an rtl/*.f file list."""
    sources, includes = [], []
    for line in _rtl(name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes.append(_rtl(line[len("+incdir+"):]))
        elif line.startswith("-f "):
            more, inc = read_filelist(line[3:].strip())
            sources += more
            includes += inc
        else:
            sources.append(_rtl(line))
    return sources, includes


def run(name, toplevel, test_module, filelists=(), sources=(), parameters=None, defines=None,
        seed=1, test_dir=None, build_args=()):
    """Build toplevel into build/sim/<name> and run test_module; fail on any failed test."""
    srcs, incs = [], [RTL_ROOT / "rtl" / "common"]
    for filelist in filelists:
        more, inc = read_filelist(filelist)
        srcs += more
        incs += inc
    srcs += [_rtl(s) for s in sources]
    srcs = list(dict.fromkeys(srcs))
    if COVERAGE:
        name = f"{name}_cov"
        build_args = [*COVERAGE_ARGS, *build_args]
    build_dir = BUILD / name
    runner = get_runner("verilator")
    try:
        runner.build(
            sources=srcs,
            includes=list(dict.fromkeys(incs)),
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_dir=build_dir,
            build_args=[
                "--assert", "--x-assign", "unique", "--x-initial", "unique",
                "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
                "-O2", "--output-split", "20000", "-j", os.environ.get("NRV_BUILD_JOBS", "4"),
                *build_args,
            ],
            timescale=("1ns", "1ps"),
        )
    except Exception as error:
        raise RuntimeError(f"NRV_BUILD_FAILED {name}: {error}") from error
    # Remove an old results file so that a crashed run cannot read as a pass
    results_xml = build_dir / f"{name}.results.xml"
    results_xml.unlink(missing_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        coverage_file = build_dir / f"coverage_{test_module}_seed{seed}.dat"
        coverage_file.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    results = runner.test(
        results_xml=str(results_xml),
        hdl_toplevel=toplevel,
        test_module=test_module,
        build_dir=build_dir,
        test_dir=test_dir or build_dir,
        seed=seed,
        plusargs=plusargs,
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(ROOT / "dv" / "model"),
                                                   str(Path(test_dir or ".").resolve()),
                                                   os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(results)
    assert total > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {total} cocotb tests failed"
    if COVERAGE:
        assert coverage_file.is_file(), f"{name}: the simulation wrote no coverage data"
