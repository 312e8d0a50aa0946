"""Inline top tests"""
import sys
from pathlib import Path

import pytest

# Put the testbench and the model on sys.path, which the runner hands to the simulator
DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV), str(DV / "model")]
from nrv_sim import run  # noqa: E402

HERE = Path(__file__).parent


# The 384-lane build counts no coverage and compiles at -O0, as for the lookaside top
def run_inline(module, lanes=64, testcase=None):
    wide = lanes > 64
    name = f"inline_lanes{lanes}" if wide else "inline"
    run(name, "nrv_ldpc_inline_top", module, filelists=["rtl/inline.f", "rtl/sva_inline.f"],
        parameters={"LANES": lanes}, defines={"NRV_LANES": lanes}, test_dir=HERE,
        public_depth=1, coverage=not wide, cxx_opt="-O0" if wide else None, testcase=testcase, split=True)


def test_inline_decode():
    run_inline("inline_decode")


def test_inline_errors():
    run_inline("inline_errors")


def test_inline_harq():
    run_inline("inline_harq")


def test_inline_dma_errors():
    run_inline("inline_dma_errors")


def test_inline_harq_wait():
    run_inline("inline_harq_wait")


def test_inline_reset():
    run_inline("inline_reset")


def test_inline_order():
    run_inline("inline_order")


def test_inline_offset():
    run_inline("inline_offset")


def test_inline_corr():
    run_inline("inline_corr")


# Several code blocks need Zc of 208 or more, which only a full-width build decodes. That build costs
# about 7 processor minutes for a run of seconds, so the test runs in make test-long.
@pytest.mark.long
def test_inline_multi_block():
    run_inline("inline_multi", lanes=384)


# The same write-response case with TBs of two and three code blocks
@pytest.mark.long
def test_inline_harq_wait_multi_block():
    run_inline("inline_harq_wait", lanes=384)


def test_inline_halves():
    run_inline("inline_halves")


# TBs of four and five code blocks need the full-width build, as above
@pytest.mark.long
def test_inline_halves_multi_block():
    run_inline("inline_halves_wide", lanes=384)


def test_inline_queue():
    run_inline("inline_queue_tests")


def test_inline_harq_order():
    run_inline("inline_harq_order")


def test_inline_abort_stream():
    run_inline("inline_abort_stream")


def test_inline_harq_fmt():
    run_inline("inline_harq_fmt")


def test_inline_skip():
    run_inline("inline_skip")


# Four transmissions and mixed formats on TBs of two and three code blocks, which need the full-width build
@pytest.mark.long
def test_inline_harq_fmt_multi_block():
    run_inline("inline_harq_fmt", lanes=384, testcase="four_transmissions,mixed_formats")


# The abort of code blocks waiting ahead of rate recovery needs TBs of two and four code blocks, as above
@pytest.mark.long
def test_inline_abort_held_multi_block():
    run_inline("inline_abort_held", lanes=384)


def test_inline_caps():
    run_inline("inline_caps")


def test_inline_stalled_status():
    run_inline("inline_stalled_status")


def test_inline_short_reset():
    run_inline("inline_short_reset")


def test_inline_long_tail():
    run_inline("inline_long_tail")
