"""Lookaside top-level tests"""
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from nrv_sim import run  # noqa: E402

HERE = Path(__file__).parent
FILELISTS = ["rtl/lookaside.f", "rtl/sva.f"]
TOP = "nrv_ldpc_lookaside_top"


# The 384-lane build counts cover points but no lines, because the 64-lane builds and the 384-lane core count
# the same RTL and line instrumentation more than doubles its compile time. Its cover points are needed for the
# DMA clients that reach 16 writes in flight only above 64 lanes. Its C++ is compiled at -O0, which saves more
# build time than its short run loses.
def build(name, lanes, module):
    wide = lanes > 64
    run(name, TOP, module, filelists=FILELISTS, parameters={"LANES": lanes}, defines={"NRV_LANES": lanes},
        test_dir=HERE, public_depth=1, build_args=["--no-coverage-line"] if wide else [],
        cxx_opt="-O0" if wide else None)


def test_top_lanes64():
    build("top64", 64, "top_tests")


def test_top_errors_lanes64():
    build("top64", 64, "top_error_tests")


def test_top_lanes384():
    build("top384", 384, "top_wide_tests")


def test_top_halves_lanes64():
    build("top64", 64, "top_halves_tests")


def test_top_halves_lanes384():
    build("top384", 384, "top_wide_halves_tests")


def test_top_harq_fmt_lanes384():
    build("top384", 384, "top_wide_harq_fmt_tests")


def test_top_queue_lanes64():
    build("top64", 64, "top_queue_tests")


def test_top_queue_abort_lanes64():
    build("top64", 64, "top_queue_abort_tests")


def test_top_cover_lanes64():
    build("top64", 64, "top_cover_tests")


def test_top_offset_lanes64():
    build("top64", 64, "top_offset_tests")


def test_top_corr_lanes64():
    build("top64", 64, "top_corr_tests")


def test_top_harq_fmt_lanes64():
    build("top64", 64, "top_harq_fmt_tests")


# Two flushes of 32,760 descriptors take close to a million cycles, so the wrap runs in make test-long only
@pytest.mark.long
def test_top_queue_wrap_lanes64():
    build("top64", 64, "top_queue_wrap_tests")
