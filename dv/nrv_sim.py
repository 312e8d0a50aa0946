"""Build and run cocotb test modules on Verilator."""
import fcntl
import os
import resource
import sys
import time
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[1]

# A mutant run points NRV_RTL_ROOT at a mutated copy of the tree and builds elsewhere
RTL_ROOT = Path(os.environ.get("NRV_RTL_ROOT", ROOT))
BUILD = Path(os.environ.get("NRV_BUILD_ROOT", ROOT / "build" / "sim"))
TIMING = BUILD / "timing.tsv"

# Test builds count coverage unless NRV_COVERAGE=0 or the build opts out, so that make coverage only merges
COVERAGE = os.environ.get("NRV_COVERAGE", "1") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", str(ROOT / "dv" / "coverage.vlt")]

# Compile the evaluation code at -O1 and the constructors at -O0, because build time outweighs run time.
# NRV_CXX_OPT overrides the level of every build, as the mutant runs do.
CXX_OPT = "-O1"
BUILD_JOBS = int(os.environ.get("NRV_BUILD_JOBS", "2"))

# Compile the split models with clang, which takes about a third less processor time than GCC on them and
# gives code of the same speed, and the small models compiled as one file with GCC, which is faster there.
# NRV_CXX=g++ selects GCC for every build, as the mutant runs do, because ccache reuses GCC's objects of a
# precompiled header and not clang's. GCC skips dead-store elimination, which takes about two thirds of its
# -O1 compile of the large evaluation functions and gains the model almost nothing. Verilator's runtime
# flags name some warnings that only GCC knows.
CXX_SPLIT = os.environ.get("NRV_CXX", "clang++")
CXX_FLAGS = {"g++": "-fno-tree-dse", "clang++": "-Wno-unknown-warning-option"}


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


def log(message):
    print(f"nrv_sim: {message}", flush=True)


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def record_time(name, step, seconds, cpu):
    """Append wall and processor seconds; processor time stays meaningful on a loaded machine."""
    BUILD.mkdir(parents=True, exist_ok=True)
    with TIMING.open("a") as handle:
        handle.write(f"{name}\t{step}\t{seconds:.1f}\t{cpu:.1f}\n")


def build(name, toplevel, filelists=(), sources=(), parameters=None, defines=None, build_args=(), public_depth=None,
          coverage=True, cxx_opt=None, split=False):
    """Build toplevel into build/sim/<name> once; later calls with the same inputs reuse it.

    public_depth limits the signals that the testbench can reach to that many levels of hierarchy. Every
    signal of a large build made visible costs compile time, so the top-level builds expose their ports only,
    and such builds expose no parameters.
    coverage=False leaves a build uninstrumented, and cxx_opt overrides the C++ level of its evaluation code.
    split=True compiles the model in several files with a precompiled header, which the top-level, core and
    larger unit builds gain from. A small unit build is compiled as one file, because its two precompiled
    headers cost more processor time than its whole model.
    """
    coverage = coverage and COVERAGE
    cxx_opt = os.environ.get("NRV_CXX_OPT", cxx_opt or CXX_OPT)
    cxx = CXX_SPLIT if split else "g++"
    srcs, incs = [], [RTL_ROOT / "rtl" / "common"]
    for filelist in filelists:
        more, inc = read_filelist(filelist)
        srcs += more
        incs += inc
    srcs += [_rtl(s) for s in sources]
    srcs = list(dict.fromkeys(srcs))
    build_dir = BUILD / name
    args = [
        "--assert", "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
        "-O2", "--output-split", "5000", "--output-split-cfuncs", "2000",
        "-j", str(BUILD_JOBS), "-CFLAGS", CXX_FLAGS[cxx],
        *(COVERAGE_ARGS if coverage else []),
        *(["--no-public-flat-rw", "--public-depth", str(public_depth)] if public_depth else []),
        *build_args,
        *os.environ.get("NRV_VERILATOR_ARGS", "").split(),
    ]

    # Set the make job count, which the runner otherwise fixes at four
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    os.environ["MAKEFLAGS"] = f"CXX={cxx} LINK={cxx} OPT_FAST={cxx_opt} OPT_GLOBAL={cxx_opt} OPT_SLOW=-O0" + \
        ("" if split else " VM_PARALLEL_BUILDS=0")
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    if "OBJCACHE" not in os.environ and any((Path(p) / "ccache").is_file()
                                            for p in os.environ.get("PATH", "").split(os.pathsep)):
        os.environ["OBJCACHE"] = "ccache"

    # Hold a lock so that tests sharing one build wait for a single compile
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        started, cpu = time.monotonic(), child_cpu()
        log(f"building {name} ({toplevel}, {cxx} {cxx_opt}, {'split' if split else 'one file'}, "
            f"coverage {'on' if coverage else 'off'})")
        runner = get_runner("verilator")
        try:
            runner.build(
                sources=srcs,
                includes=list(dict.fromkeys(incs)),
                hdl_toplevel=toplevel,
                parameters=parameters or {},
                defines=defines or {},
                build_dir=build_dir,
                build_args=args,
                timescale=("1ns", "1ps"),
            )
        except Exception as error:
            raise RuntimeError(f"NRV_BUILD_FAILED {name}: {error}") from error
        seconds, cpu = time.monotonic() - started, child_cpu() - cpu
        record_time(name, "build", seconds, cpu)
        log(f"built {name} in {seconds:.0f} s, {cpu:.0f} s of processor time")
    return runner, build_dir


def run(name, toplevel, test_module, filelists=(), sources=(), parameters=None, defines=None,
        seed=1, test_dir=None, build_args=(), testcase=None, paths=(), public_depth=None, coverage=True,
        cxx_opt=None, split=False):
    """Build toplevel into build/sim/<name>, run one or more test modules, fail on any failed test."""
    modules = [test_module] if isinstance(test_module, str) else list(test_module)

    # Let a mutant run narrow the modules to the one cocotb test that catches its fault
    testcase = testcase or os.environ.get("NRV_TESTCASE") or None
    runner, build_dir = build(name, toplevel, filelists, sources, parameters, defines, build_args, public_depth,
                              coverage, cxx_opt, split)
    coverage = coverage and COVERAGE
    label = "+".join(modules) + (f".{testcase}" if testcase else "")

    # Remove an old results file so that a crashed run cannot read as a pass
    results_xml = build_dir / f"{label}.results.xml"
    results_xml.unlink(missing_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    coverage_file = build_dir / f"coverage_{label}_seed{seed}.dat"
    coverage_file.unlink(missing_ok=True)
    if coverage:
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    test_dir = Path(test_dir or build_dir).resolve()

    # The runner hands sys.path to the simulator as its PYTHONPATH
    for folder in (ROOT / "dv", ROOT / "dv" / "model", test_dir, *map(Path, paths)):
        if str(folder) not in sys.path:
            sys.path.insert(0, str(folder))
    started, cpu = time.monotonic(), child_cpu()
    log(f"running {label} on {name}")
    results = runner.test(
        results_xml=str(results_xml),
        hdl_toplevel=toplevel,
        test_module=modules,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=test_dir,
        seed=seed,
        plusargs=plusargs,
    )
    seconds, cpu = time.monotonic() - started, child_cpu() - cpu
    record_time(f"{name}:{label}", "run", seconds, cpu)
    total, failed = get_results(results)
    log(f"{label} on {name}: {total - failed} of {total} cocotb tests passed in {seconds:.0f} s")
    assert total > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {total} cocotb tests failed"
    if coverage:
        assert coverage_file.is_file(), f"{name}: the simulation wrote no coverage data"
