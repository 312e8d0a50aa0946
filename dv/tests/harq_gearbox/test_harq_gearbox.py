"""HARQ expander and compressor unit tests"""
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from nrv_model import harq  # noqa: E402
from nrv_sim import RTL_ROOT, run  # noqa: E402

CHECKERS = ["rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_fifo_sva.sv"]


def rtl_levels(bits):
    """Level table of a format as the RTL defines it, lowest level first."""
    text = (RTL_ROOT / "rtl" / "common" / "nrv_defs.vh").read_text()
    match = re.search(rf"`define\s+NRV_HARQ_LEVELS_{bits}\s+\{{([^}}]*)\}}", text)
    assert match, f"NRV_HARQ_LEVELS_{bits} not found"
    return tuple(int(level.split("'d")[1]) for level in reversed(match.group(1).split(",")))


def check_levels():
    for fmt in (harq.FMT_5, harq.FMT_4):
        bits = harq.entry_bits(fmt)
        assert rtl_levels(bits) == harq.LEVELS[fmt], \
            f"NRV_HARQ_LEVELS_{bits} {rtl_levels(bits)} differs from the model's {harq.LEVELS[fmt]}"


def _run(unit):
    check_levels()
    run(f"harq_{unit}", f"nrv_harq_{unit}", f"harq_{unit}_tests", filelists=["rtl/common.f"],
        sources=[f"rtl/rx/nrv_harq_{unit}.v", *CHECKERS, f"rtl/sva/nrv_harq_{unit}_sva.sv"],
        test_dir=Path(__file__).parent)


def test_harq_expand():
    _run("expand")


def test_harq_compress():
    _run("compress")
