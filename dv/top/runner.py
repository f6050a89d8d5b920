"""Build and run the top-level testbench with the cocotb runner and Verilator.

build_top(size) builds uaru_top once per size ("full" or "small") into build/top_full or
build/top_small, under a file lock so that two pytest runs never build the same folder at
once. A stamp of the sources and arguments lets later calls reuse the binary.
run_top(size, module, testcase) runs cocotb tests of one module and fails the calling pytest
test when any cocotb test fails. Each test draws its stimulus from its own fixed seed, and the
simulation starts from Verilator's initial state of seed 1, unless UARU_SEED gives a run seed
(see run_seed).
"""

import fcntl
import hashlib
import os
import sys
from contextlib import contextmanager
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TOP_DIR = Path(__file__).resolve().parent
MODEL_DIR = REPO / "dv" / "model"
TOPLEVEL = "uaru_top"
DEFAULT_SEED = 20261

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O3",
    "--output-split",
    "20000",
]
PLUSARGS = ["+verilator+rand+reset+2"]
VERILATOR_DEFAULT_SEED = 1
VERILATOR_SEED = "+verilator+seed+"


def run_seed():
    """Run seed from UARU_SEED, or None when unset.

    A run seed moves the stimulus of every test (env.stimulus_random) and becomes the Verilator seed
    of the initial state. Verilator takes seeds from 1 to 2**31 - 1, and 0 would pick one at random.
    """
    text = os.environ.get("UARU_SEED", "").strip()
    if not text:
        return None
    seed = int(text)
    if not 1 <= seed < 2**31:
        raise ValueError(f"UARU_SEED must be from 1 to {2**31 - 1}, not {seed}")
    return seed


def verilator_seed(plusargs=()):
    """Seed of Verilator's initial state: the one plusargs name, else the run seed, else 1."""
    named = [arg[len(VERILATOR_SEED) :] for arg in plusargs if arg.startswith(VERILATOR_SEED)]
    if named:
        return int(named[-1])
    seed = run_seed()
    return VERILATOR_DEFAULT_SEED if seed is None else seed


def build_dir(size):
    # Coverage builds have their own folders, as the unit builds do (dv/conftest.py)
    if os.environ.get("UARU_COVERAGE", "") not in ("", "0"):
        return REPO / "build" / "cov" / f"top_{size}"
    return REPO / "build" / f"top_{size}"


def read_filelist(path, sources=None, defines=None, includes=None):
    """Sources, defines and include folders of a .f file, following -f lines.

    Paths in a file list are relative to the repository root.
    """
    sources = [] if sources is None else sources
    defines = {} if defines is None else defines
    includes = [] if includes is None else includes
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            read_filelist(REPO / line[3:].strip(), sources, defines, includes)
        elif line.startswith("+incdir+"):
            includes += [REPO / part for part in line[len("+incdir+") :].split("+") if part]
        elif line.startswith("+define+"):
            for item in line[len("+define+") :].split("+"):
                if item:
                    name, _, value = item.partition("=")
                    defines[name] = value if value else 1
        else:
            source = REPO / line
            if source not in sources:
                sources.append(source)
    return sources, defines, includes


@contextmanager
def _locked(path):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def _stamp(sources, defines, includes):
    digest = hashlib.sha256()
    digest.update(repr((BUILD_ARGS, sorted(defines.items()), [str(i) for i in includes])).encode())
    for source in sources:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    for include in includes:
        for header in sorted(Path(include).glob("*.sv*")):
            digest.update(header.read_bytes())
    return digest.hexdigest()


PUBLIC_CONTROL = TOP_DIR / "uaru_top_ports.vlt"
COVER_POINTS = REPO / "dv" / "coverage" / "uaru_top_cover.sv"


def _runner():
    from cocotb_tools.runner import Verilator

    class PortsOnlyVerilator(Verilator):
        """The stock runner makes every signal public. This one leaves that to the
        control file, which opens only the ports of the top."""

        def _build_command(self):
            commands = super()._build_command()
            commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
            return commands

    return PortsOnlyVerilator()


def build_top(size):
    """Build uaru_top for size "full" or "small" unless an up-to-date build exists."""
    assert size in ("full", "small")
    sources, defines, includes = read_filelist(REPO / "rtl" / "uaru.f")
    read_filelist(REPO / "rtl" / "sva.f", sources, defines, includes)
    sources.append(COVER_POINTS)
    if size == "small":
        defines["UARU_SIZE_SMALL"] = 1
    folder = build_dir(size)
    sources = [PUBLIC_CONTROL] + sources
    with _locked(folder.parent / f"{folder.name}.lock"):
        stamp = _stamp(sources, defines, includes)
        stamp_file = folder / "build.stamp"
        binary = folder / TOPLEVEL
        if binary.exists() and stamp_file.exists() and stamp_file.read_text() == stamp:
            return folder
        if stamp_file.exists():
            stamp_file.unlink()
        runner = _runner()
        from cocotb_tools.runner import VerilatorControlFile, Verilog

        runner.build(
            sources=[VerilatorControlFile(sources[0])] + [Verilog(source) for source in sources[1:]],
            includes=includes,
            defines=defines,
            hdl_toplevel=TOPLEVEL,
            build_args=BUILD_ARGS,
            build_dir=folder,
            timescale=("1ns", "1ps"),
            always=True,
            log_file=folder / "build.log",
        )
        stamp_file.write_text(stamp)
    return folder


def run_top(size, module, testcase=None, seed=None, extra_env=None, plusargs=(), assertion_failures=0):
    """Run cocotb module (a file name in dv/top without .py) on the size's build.

    testcase is a name or a list of names (all tests of the module when None). plusargs go
    to the simulator after the usual ones and name the run folder too. seed is cocotb's own
    (DEFAULT_SEED, or the run seed when one is given). Fails the calling pytest test if the
    simulation fails or any cocotb test fails.

    assertion_failures lets that many failed assertions pass without ending the run, and the
    next one ends it as usual. The simulator then exits with an error code, which is not
    taken as a failure, so the caller must check the log (sim.log next to the returned
    results file) for exactly the failures it expects.
    """
    import pytest
    from cocotb_tools.check_results import get_results

    folder = build_top(size)
    names = [testcase] if isinstance(testcase, str) else testcase
    label = module + ("" if names is None else "_" + "_".join(names))
    label += "".join("_" + "_".join(part for part in plusarg.split("+") if part) for plusarg in plusargs)
    stimulus_seed = run_seed()
    initial_seed = verilator_seed(plusargs)
    if stimulus_seed is not None:
        label += f"_seed_{stimulus_seed}"
    if seed is None:
        seed = DEFAULT_SEED if stimulus_seed is None else stimulus_seed
    seeds = f"UARU_SEED={'unset' if stimulus_seed is None else stimulus_seed}, {VERILATOR_SEED}{initial_seed}"
    simulator_args = PLUSARGS + list(plusargs)
    if not any(arg.startswith(VERILATOR_SEED) for arg in plusargs):
        simulator_args.append(f"{VERILATOR_SEED}{initial_seed}")
    test_dir = folder / "runs" / label
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    # The runner passes sys.path on to the simulator as PYTHONPATH.
    for folder_path in (str(MODEL_DIR), str(TOP_DIR)):
        if folder_path not in sys.path:
            sys.path.insert(0, folder_path)
    environment = {"UARU_SIZE": size}
    for name in ("UARU_DUMP", "UARU_MAX_ERRORS", "UARU_PORT_TRACE", "UARU_SEED"):
        if name in os.environ:
            environment[name] = os.environ[name]
    environment.update(extra_env or {})
    if assertion_failures:
        simulator_args.insert(0, f"+verilator+error+limit+{assertion_failures + 1}")
    runner = _runner()
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            testcase=names,
            seed=seed,
            plusargs=simulator_args,
            extra_env=environment,
            build_dir=folder,
            test_dir=test_dir,
            results_xml=str(results),
            log_file=test_dir / "sim.log",
        )
    except RuntimeError:
        # The simulator's exit code after a failed assertion that the error limit let pass
        if not assertion_failures or not results.exists():
            raise
    except SystemExit as stop:
        # Under pytest the runner exits when a cocotb test fails.
        if results.exists():
            tests, failed = get_results(results)
            pytest.fail(f"{failed} of {tests} cocotb tests failed in {label} ({seeds}), see {test_dir / 'sim.log'}")
        pytest.fail(f"simulation of {label} ({seeds}) ended with {stop.code} and no results, see {test_dir / 'sim.log'}")
    tests, failed = get_results(results)
    if tests == 0 or failed:
        pytest.fail(f"{failed} of {tests} cocotb tests failed in {label} ({seeds}), see {test_dir / 'sim.log'}")
    return results
