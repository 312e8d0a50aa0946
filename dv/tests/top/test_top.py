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
# DMA clients that reach 16 writes in flight only above 64 lanes.
def build(name, lanes, module, testcase=None):
    wide = lanes > 64
    run(name, TOP, module, filelists=FILELISTS, parameters={"LANES": lanes}, defines={"NRV_LANES": lanes},
        test_dir=HERE, public_depth=1, build_args=["--no-coverage-line"] if wide else [], testcase=testcase,
        split=True)


# make test-long runs the 5- and 4-bit throughput cases and the 384-lane HARQ format module, to shorten CI on
# two cores
WIDE_CASES = ("EncodeThenDecodeZc384,BackToBackMultiBlock,Throughput,ThroughputDdr,SingleBlockStream,ClientWrites,"
              "AbortOnBothCores,FailedMultiBlockHarq")
WIDE_FORMAT_CASES = "Throughput5Bit,Throughput4Bit,ThroughputDdr5Bit,ThroughputDdr4Bit"


def test_top_lanes64():
    build("top64", 64, "top_tests")


def test_top_errors_lanes64():
    build("top64", 64, "top_error_tests")


def test_top_lanes384():
    build("top384", 384, "top_wide_tests", WIDE_CASES)


@pytest.mark.long
def test_top_throughput_formats_lanes384():
    build("top384", 384, "top_wide_tests", WIDE_FORMAT_CASES)


def test_top_halves_lanes64():
    build("top64", 64, "top_halves_tests")


def test_top_halves_lanes384():
    build("top384", 384, "top_wide_halves_tests")


# Jobs of several code blocks need Zc above 64, so the abort of code blocks waiting ahead of rate recovery runs on
# the 384-lane build
def test_top_abort_held_lanes384():
    build("top384", 384, "top_wide_abort_tests")


@pytest.mark.long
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


def test_top_skip_lanes64():
    build("top64", 64, "top_skip_tests")


def test_top_short_reset_lanes64():
    build("top64", 64, "top_short_reset_tests")


# Two flushes of 32,760 descriptors take close to a million cycles, so the wrap runs in make test-long only
@pytest.mark.long
def test_top_queue_wrap_lanes64():
    build("top64", 64, "top_queue_wrap_tests")
