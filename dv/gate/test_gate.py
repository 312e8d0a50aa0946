"""Decoder core netlist checks against the reduced-lane RTL"""
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).parent
sys.path.insert(0, str(ROOT / "dv"))
from nrv_sim import run  # noqa: E402

LANES = int(os.environ.get("NRV_GATE_LANES", "16"))
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELL_MODELS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"


def test_core_rtl():
    """The same tests on the RTL at the lane count of the layout"""
    os.environ["NRV_GATE_LANES"] = str(LANES)
    run(f"dec_core_tb_{LANES}", "nrv_dec_core", "gate_core_tests", parameters={"LANES": LANES},
        defines={"NRV_LANES": LANES}, test_dir=HERE, filelists=["rtl/core.f"])


def test_core_netlist():
    """The layout netlist with the PDK's cell models and the project's macro models, in Icarus"""
    netlist = Path(os.environ.get("NRV_NETLIST", ""))
    assert netlist.is_file(), f"no netlist at '{netlist}': run make pnr first or set NRV_NETLIST"
    cells = sorted(CELL_MODELS.glob("*RVT*.v"))
    assert cells, f"no ASAP7 RVT cell models in {CELL_MODELS}"
    macros = sorted([*HERE.glob("nrv_gate_*.v"), *HERE.glob("fake*.v")])
    print(f"gate: netlist {netlist}, {len(cells)} cell libraries, {len(macros)} macro models", flush=True)

    build_dir = ROOT / "build" / "gate" / netlist.stem
    runner = get_runner("icarus")
    runner.build(sources=[netlist, *cells, CELL_MODELS / "empty.v", *macros], hdl_toplevel="nrv_dec_core",
                 build_dir=build_dir, timescale=("1ns", "1ps"), always=True)
    results_xml = build_dir / "results.xml"
    results_xml.unlink(missing_ok=True)
    results = runner.test(hdl_toplevel="nrv_dec_core", test_module="gate_core_tests", build_dir=build_dir,
                          test_dir=HERE, results_xml=str(results_xml),
                          extra_env={"PYTHONPATH": str(HERE), "NRV_GATE_LANES": str(LANES)})
    total, failed = get_results(results)
    assert total > 0, "no cocotb test ran on the netlist"
    assert failed == 0, f"{failed} of {total} cocotb tests failed on the netlist"
