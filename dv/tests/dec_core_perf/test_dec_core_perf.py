"""Decoder core throughput, stress and reduced-build tests."""
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from nrv_sim import run  # noqa: E402

SOURCES = [
    "rtl/common/nrv_ram_1r1w.v",
    "rtl/common/nrv_ram_1rw.v",
    "rtl/core/nrv_bg_rom.v",
    "rtl/core/nrv_sched_rom.v",
    "rtl/core/nrv_cyclic_shift.v",
    "rtl/core/nrv_dec_input.v",
    "rtl/core/nrv_dec_output.v",
    "rtl/core/nrv_dec_shift_calc.v",
    "rtl/core/nrv_dec_cnu.v",
    "rtl/core/nrv_dec_datapath.v",
    "rtl/core/nrv_sched_block.v",
    "rtl/core/nrv_sched_issue.v",
    "rtl/core/nrv_sched_write.v",
    "rtl/core/nrv_layer_sched.v",
    "rtl/core/nrv_dec_core.v",
    "rtl/sva/nrv_hs_checker.sv",
    "rtl/sva/nrv_dec_core_sva.sv",
    "rtl/sva/nrv_dec_scoreboard_sva.sv",
]


def test_dec_core_perf_384():
    run("dec_core_perf_384", "nrv_dec_core", "core_perf_tests", sources=SOURCES, test_dir=HERE)


def test_dec_core_perf_small():
    run("dec_core_perf_64", "nrv_dec_core", "core_small_tests", sources=SOURCES,
        parameters={"LANES": 64}, test_dir=HERE)
