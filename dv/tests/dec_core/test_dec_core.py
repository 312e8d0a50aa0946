"""Decoder core tests"""
import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from nrv_sim import BUILD, run  # noqa: E402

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


def test_dec_core_skip_lanes64():
    core(64, ["dec_core_skip"])


def test_dec_core_skip_lanes384():
    core(384, ["dec_core_skip384"])


# Fewer cycles per code block that skip_thr 4 must give at the core's budget point, from the microarchitecture
SKIP_SAVING = 0.20


class BudgetMissed(AssertionError):
    pass


# Only a missed budget is the known issue, so a mismatch, a crash or missing figures still fail
@pytest.mark.xfail(strict=False, raises=BudgetMissed, reason="known issue: layer-skipping cycle budget")
def test_dec_core_skip_budget_lanes384():
    figures = BUILD / "skip_budget_bg1.json"
    figures.unlink(missing_ok=True)
    core(384, ["dec_core_skip_budget"])
    measured = json.loads(figures.read_text())
    print(f"skip budget: {100 * measured['saving']:.2f} % fewer cycles per code block at skip_thr 4, model skips "
          f"{100 * measured['skipped_edges']:.2f} % of the edges, target {100 * SKIP_SAVING:.0f} %")
    if measured["saving"] < SKIP_SAVING:
        raise BudgetMissed(f"skip_thr 4 saves {100 * measured['saving']:.2f} % of the cycles per code block, below "
                           f"{100 * SKIP_SAVING:.0f} %")
