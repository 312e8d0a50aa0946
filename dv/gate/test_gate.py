"""Decoder core netlist checks against the reduced-lane RTL"""
import os
import re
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

# RTL glue of the core and of a lane half, and the units laid out below them
GLUE = [ROOT / "rtl" / "core" / name for name in ("nrv_dec_core.v", "nrv_dec_half.v")]
UNITS = ("nrv_dec_input", "nrv_layer_sched", "nrv_dec_datapath", "nrv_dec_output")


def test_core_rtl():
    """The same tests on the RTL at the lane count of the layout"""
    os.environ["NRV_GATE_LANES"] = str(LANES)
    run(f"dec_core_tb_{LANES}", "nrv_dec_core", "gate_core_tests", parameters={"LANES": LANES},
        defines={"NRV_LANES": LANES}, test_dir=HERE, filelists=["rtl/core.f"], split=True)


def glue_parameters(unit):
    """Names of the parameters that the glue file instantiating a unit passes to it."""
    for glue in GLUE:
        text = glue.read_text()
        instance = re.search(rf"^\s*{unit}\s*#\((.*?)\)\s*u_\w+\s*\(", text, re.S | re.M)
        if instance:
            return glue.name, re.findall(r"\.(\w+)\s*\(", instance.group(1))
    raise AssertionError(f"no core glue file instantiates {unit}")


def lane_netlist(netlist, build_dir):
    """Copy a unit netlist and declare the parameters that its glue passes to the unit.

    The netlist no longer has them, and their values are unused. Each unit was built with its own defaults, one
    port copy, which is what the glue passes at the lane counts of the layout. Both halves instantiate the one
    input and datapath module that the netlist declares.
    """
    text = netlist.read_text()
    header = re.search(r"^module (\w+)\s*\(.*?\);", text, re.S | re.M)
    assert header, f"no module header in {netlist}"
    glue, names = glue_parameters(header.group(1))
    declared = "".join(f"  parameter {name} = {LANES if name == 'LANES' else 1};\n" for name in names)
    copy = build_dir / f"{header.group(1)}.v"
    copy.write_text(f"{text[:header.end()]}\n{declared}{text[header.end():]}")
    print(f"gate: {header.group(1)} declares {', '.join(names) or 'no parameters'} for {glue}", flush=True)
    return header.group(1), copy


def test_core_netlist():
    """The core glue with every unit replaced by its routed netlist, in Icarus"""
    netlists = [Path(name) for name in os.environ.get("NRV_NETLISTS", "").split()]
    assert netlists, "no unit netlists given: run make pnr first or set NRV_NETLISTS"
    for netlist in netlists:
        assert netlist.is_file(), f"no netlist at '{netlist}': run make pnr first"
    cells = [path for path in sorted(CELL_MODELS.glob("*RVT*.v")) if "_SEQ_" not in path.name]
    assert cells, f"no ASAP7 RVT cell models in {CELL_MODELS}"
    models = sorted([*HERE.glob("nrv_gate_*.v"), *HERE.glob("fake*.v"), *HERE.glob("*_ASAP7_75t_R.v")])

    # Build the core from its own RTL with the routed units below it
    build_dir = ROOT / "build" / "gate" / f"dec_core_{LANES}"
    build_dir.mkdir(parents=True, exist_ok=True)
    units = dict(lane_netlist(netlist, build_dir) for netlist in netlists)
    missing = [unit for unit in UNITS if unit not in units]
    assert not missing, f"no netlist of {', '.join(missing)} in NRV_NETLISTS"
    assert len(units) == len(netlists), "two netlists declare the same unit"
    print(f"gate: units {', '.join(units)} from routed netlists, {len(cells)} cell libraries, "
          f"{len(models)} macro and flip-flop models", flush=True)
    runner = get_runner("icarus")
    runner.build(sources=[*GLUE, *units.values(), *cells, CELL_MODELS / "empty.v", *models],
                 includes=[ROOT / "rtl" / "common"], defines={"NRV_LANES": LANES}, parameters={"LANES": LANES},
                 hdl_toplevel="nrv_dec_core", build_dir=build_dir, timescale=("1ns", "1ps"), always=True)
    results_xml = build_dir / "results.xml"
    results_xml.unlink(missing_ok=True)
    results = runner.test(hdl_toplevel="nrv_dec_core", test_module="gate_core_tests", build_dir=build_dir,
                          test_dir=HERE, results_xml=str(results_xml),
                          extra_env={"PYTHONPATH": str(HERE), "NRV_GATE_LANES": str(LANES), "NRV_GATE_NETLIST": "1"})
    total, failed = get_results(results)
    assert total > 0, "no cocotb test ran on the netlist"
    assert failed == 0, f"{failed} of {total} cocotb tests failed on the netlist"
