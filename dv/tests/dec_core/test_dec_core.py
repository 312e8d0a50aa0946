"""Decoder core tests"""
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from nrv_sim import run  # noqa: E402

# The throughput and small-build modules live beside their own environment. The depth of public signals reaches
# the scheduler's observation points and the posterior write of each half's datapath.
PERF = HERE.parent / "dec_core_perf"
CHECKERS = ["rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_fifo_sva.sv", "rtl/sva/nrv_dec_core_sva.sv",
            "rtl/sva/nrv_dec_input_sva.sv", "rtl/sva/nrv_dec_output_sva.sv", "rtl/sva/nrv_dec_scoreboard_sva.sv",
            "rtl/sva/nrv_dec_stream_props_sva.sv"]


def core(lanes, modules):
    run(f"dec_core_{lanes}", "nrv_dec_core", modules, filelists=["rtl/core.f"], sources=CHECKERS,
        parameters={"LANES": lanes}, defines={"NRV_LANES": lanes}, test_dir=HERE, paths=[PERF],
        public_depth=4, split=True)


def test_dec_core_lanes64():
    core(64, ["dec_core_lanes64", "core_small_tests"])


def test_dec_core_lanes384():
    core(384, ["dec_core_lanes384", "core_perf_tests"])
