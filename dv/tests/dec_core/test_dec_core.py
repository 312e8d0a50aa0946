"""Decoder core tests"""
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))
from nrv_sim import run  # noqa: E402

HERE = Path(__file__).parent


CORE_CHECKERS = ["rtl/sva/nrv_hs_checker.sv", "rtl/sva/nrv_fifo_sva.sv", "rtl/sva/nrv_dec_core_sva.sv",
                 "rtl/sva/nrv_dec_input_sva.sv", "rtl/sva/nrv_dec_output_sva.sv", "rtl/sva/nrv_dec_scoreboard_sva.sv"]


def core_sources():
    return {"filelists": ["rtl/core.f"], "sources": CORE_CHECKERS}


def test_dec_core_lanes64():
    run("dec_core_tb_64", "nrv_dec_core", "dec_core_lanes64", parameters={"LANES": 64},
        defines={"NRV_LANES": 64}, test_dir=HERE, **core_sources())


def test_dec_core_lanes384():
    run("dec_core_tb_384", "nrv_dec_core", "dec_core_lanes384", parameters={"LANES": 384}, test_dir=HERE,
        **core_sources())
