"""Top-level test of the synthesized small netlist of uaru_top in Icarus.

The netlist comes from the layout flow (make gate, which make pnr calls), so this test is not
part of make test. UARU_NETLIST names the netlist file. A missing netlist fails the test.
UARU_GATE_WAVES=START:END[:FILE], in ns, dumps every net of the netlist in that window into an FST
file, build/gate/uaru_top.fst unless FILE is given.
"""

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
BUILD = REPO / "build" / "gate"
DEFAULT_NETLIST = REPO / "build" / "syn" / "results" / "asap7" / "uaru" / "small" / "1_2_yosys.v"
SEED = 20261221


def cell_models():
    flow = os.environ.get("FLOW_HOME", "")
    folder = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v"))
    if not flow or not models or not (folder / "empty.v").is_file():
        pytest.fail(f"no ASAP7 cell models in {folder}, FLOW_HOME must point to the OpenROAD flow")
    return models + [folder / "empty.v"]


# The dump module is a second root of the build, and the runner's waves flag makes vvp write FST
def dump_module():
    window = os.environ.get("UARU_GATE_WAVES")
    if not window:
        return None
    start, end, *name = window.split(":", 2)
    path = Path(name[0]).resolve() if name else BUILD / "uaru_top.fst"
    module = BUILD / "uaru_gate_dump.v"
    BUILD.mkdir(parents=True, exist_ok=True)
    module.write_text(
        "module uaru_gate_dump;\n"
        "  initial begin\n"
        f"    #({float(start)});\n"
        f'    $dumpfile("{path}");\n'
        "    $dumpvars(1, uaru_top);\n"
        f"    #({float(end) - float(start)});\n"
        "    $dumpoff;\n"
        "    $dumpflush;\n"
        "  end\n"
        "endmodule\n"
    )
    return module


def test_gate_small():
    netlist = Path(os.environ.get("UARU_NETLIST", DEFAULT_NETLIST)).resolve()
    if not netlist.is_file():
        pytest.fail(f"netlist {netlist} is missing, run the small synthesis first")
    sources = [netlist] + cell_models() + sorted((REPO / "dv" / "models").glob("*.sv"))
    dump = dump_module()
    if dump:
        sources.append(dump)

    # The runner passes sys.path on to the simulator as PYTHONPATH
    for folder in (HERE, REPO / "dv" / "top", REPO / "dv" / "model"):
        if str(folder) not in sys.path:
            sys.path.insert(0, str(folder))

    runner = get_runner("icarus")
    runner.build(
        sources=sources,
        hdl_toplevel="uaru_top",
        build_args=["-s", "uaru_gate_dump"] if dump else [],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
        always=True,
        log_file=BUILD / "build.log",
    )
    results = BUILD / "results.xml"
    if results.exists():
        results.unlink()
    try:
        runner.test(
            test_module="cocotb_gate",
            hdl_toplevel="uaru_top",
            hdl_toplevel_lang="verilog",
            seed=SEED,
            waves=dump is not None,
            extra_env={"UARU_SIZE": "small"},
            build_dir=BUILD,
            test_dir=BUILD,
            results_xml=str(results),
            log_file=BUILD / "sim.log",
        )
    except SystemExit as stop:
        pytest.fail(f"gate simulation ended with {stop.code}, see {BUILD / 'sim.log'}")
    tests, failed = get_results(results)
    if tests == 0 or failed:
        pytest.fail(f"{failed} of {tests} cocotb tests failed on the netlist, see {BUILD / 'sim.log'}")
