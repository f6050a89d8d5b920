import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-CFLAGS",
    "-O1",
]
PLUSARGS = ["+verilator+rand+reset+2"]


def read_filelist(name, sources=None):
    sources = [] if sources is None else sources
    for raw in (REPO / name).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            read_filelist(line[3:].strip(), sources)
        elif REPO / line not in sources:
            sources.append(REPO / line)
    return sources


def rtl_sources():
    sources = [REPO / "rtl/pkg/uaru_pkg.sv"]
    for name in ("rtl/common.f", "rtl/trie.f", "rtl/sva_common.f", "rtl/sva_trie.f"):
        read_filelist(name, sources)
    return sources


def run(toplevel, test_module, build_name, extra_sources=(), parameters=None, env=None, seed=1):
    """Build one configuration into build/trie/<build_name> and run every cocotb test of the
    module on a fixed seed, failing the pytest test when any cocotb test fails."""
    build_dir = REPO / "build" / "trie" / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=rtl_sources() + [HERE / source for source in extra_sources],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=BUILD_ARGS,
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        build_dir=build_dir,
        test_dir=build_dir,
        plusargs=PLUSARGS,
        seed=seed,
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", ""), **(env or {})},
    )
    total, failed = get_results(results)
    assert total > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"
