import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent

# The runner hands its own sys.path to the simulator as PYTHONPATH
for path in (str(HERE), str(REPO / "dv" / "model"), str(REPO / "dv" / "unit" / "trie")):
    if path not in sys.path:
        sys.path.insert(0, path)

from trie_runner import BUILD_ARGS, PLUSARGS, read_filelist  # noqa: E402


def rtl_sources():
    sources = [REPO / "rtl/pkg/uaru_pkg.sv"]
    for name in ("rtl/common.f", "rtl/fabric.f", "rtl/trie.f", "rtl/sva_common.f", "rtl/sva_fabric.f",
                 "rtl/sva_trie.f"):
        read_filelist(name, sources)
    return sources


def run(size, testcase=None, seed=1):
    """Build tb_hostlp in the given size into build/hostlp/<size> and run the cocotb tests of
    test_hostlp (or one of them), failing when any fails."""
    build_dir = REPO / "build" / "hostlp" / size
    runner = get_runner("verilator")
    runner.build(
        sources=rtl_sources() + [HERE / "tb_hostlp.sv"],
        hdl_toplevel="tb_hostlp",
        defines={"UARU_SIZE_SMALL": 1} if size == "small" else {},
        build_args=BUILD_ARGS,
        build_dir=build_dir,
        always=False,
    )
    results = runner.test(
        hdl_toplevel="tb_hostlp",
        test_module="cocotb_hostlp",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        plusargs=PLUSARGS,
        seed=seed,
        extra_env={"HOSTLP_SIZE": size},
    )
    total, failed = get_results(results)
    assert total > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"
