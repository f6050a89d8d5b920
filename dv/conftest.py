import fcntl
import hashlib
import inspect
import os
import re
import signal
import subprocess
from contextlib import contextmanager
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner

REPO = Path(__file__).resolve().parents[1]
BUILD = REPO / "build"
COVERAGE = os.environ.get("UARU_COVERAGE", "") not in ("", "0")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_DATA = BUILD / "coverage" / "data"

# ORDER
# The longest test and one test of the small top-level build go first, so both top-level builds
# start at once. The unit tests, which build their own small testbenches, follow and keep the
# other workers busy while the top-level builds run. The other full-size tests, which spend about
# 131,000 cycles in init alone, come next, then the other top-level tests and the model tests.
FIRST = [
    "top/test_top_usecases.py::test_uc1_line_rate",
    "top/test_top_reset.py::test_reset_mid_traffic",
]
FULL_SIZE = [
    "top/test_top_acl.py::test_acl[uc3_acl_replace]",
    "top/test_top_spec_full.py::test_spec_full[full_trie_out_of_memory]",
    "top/test_top_spec_full.py::test_spec_full[full_acl4_near_capacity]",
    "top/test_top_spec_full.py::test_spec_full[full_acl6_near_capacity]",
    "top/test_top_traffic.py::test_route_changes",
    "top/test_top_traffic.py::test_line_rate",
    "top/test_top_spec_full.py::test_spec_full[full_exact_tables_full]",
]

# WALL-CLOCK LIMITS
# Every test on the full-size build, which may wait for that build or make it
FULL_SIZE_BUILD = {
    FIRST[0],
    *FULL_SIZE,
    "top/test_top_raw.py::test_raw_range_host_full",
    "top/test_top_spec_commands.py::test_spec_commands_group_bounds_full",
}


def pytest_addoption(parser):
    parser.addini("full_size_timeout", "wall-clock limit in seconds of a test on the full-size build",
                  default="0")


def rank(nodeid, position):
    if nodeid in FIRST:
        return (0, FIRST.index(nodeid))
    # The first test of every unit file goes ahead of the second, so that each build starts early
    # and no two workers wait for the same one
    if nodeid.startswith("unit/"):
        return (1, position)
    if nodeid in FULL_SIZE:
        return (2, FULL_SIZE.index(nodeid))
    if nodeid.startswith("top/"):
        return (3, 0)
    return (4, 0)


# BUILD FOLDERS
def build_folder(folder):
    """Coverage builds live beside the normal ones under build/cov."""
    folder = Path(folder).resolve()
    if not COVERAGE:
        return folder
    try:
        relative = folder.relative_to(BUILD)
    except ValueError:
        return folder
    if relative.parts[:1] == ("cov",):
        return folder
    return BUILD / "cov" / relative


@contextmanager
def locked(folder):
    lock = folder.parent / f"{folder.name}.runner.lock"
    lock.parent.mkdir(parents=True, exist_ok=True)
    with open(lock, "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


_TOOL_VERSIONS = []


def tool_versions():
    if not _TOOL_VERSIONS:
        verilator = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
        from importlib.metadata import version

        _TOOL_VERSIONS.append(f"{verilator.strip()} cocotb {version('cocotb')}")
    return _TOOL_VERSIONS[0]


def source_paths(arguments):
    paths = []
    for name in ("sources", "verilog_sources"):
        for source in arguments.get(name) or []:
            paths.append(Path(str(getattr(source, "value", source))))
    return paths


# MODEL COMPILE
# The C++ compile takes most of the CPU time of a test. Every model is compiled at -O1 instead of
# the default -Os, which cuts that time by about a quarter and leaves the simulations as fast. At
# -O0 the compile is faster still, but a top-level simulation runs about five times slower.
MAKE_ARGS = ["OPT_FAST=-O1"]
_original_build_command = cocotb_runner.Verilator._build_command


def build_command(self):
    commands = _original_build_command(self)
    commands[-1] = list(commands[-1]) + MAKE_ARGS
    return commands


cocotb_runner.Verilator._build_command = build_command


def build_stamp(arguments):
    """Hash of every input of a build: arguments, tool versions and source contents."""
    digest = hashlib.sha256()
    digest.update(repr(MAKE_ARGS).encode())
    settings = {name: value for name, value in arguments.items()
                if name not in ("self", "always", "clean", "log_file", "verbose")}
    digest.update(repr(sorted((name, repr(value)) for name, value in settings.items())).encode())
    digest.update(tool_versions().encode())
    for path in source_paths(arguments):
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    for include in arguments.get("includes") or []:
        for header in sorted(Path(str(include)).glob("*.sv*")):
            digest.update(header.read_bytes())
    return digest.hexdigest()


# SHARED BUILDS
# Every test helper builds through the cocotb runner, so the runner is wrapped here once. A build
# folder is locked while it is built, and a build whose inputs are unchanged is reused, so
# parallel workers never build one folder twice or at the same time.
_original_build = cocotb_runner.Verilator.build
_original_test = cocotb_runner.Verilator.test
_build_signature = inspect.signature(_original_build)
_test_signature = inspect.signature(_original_test)


# The per-test limit of make test runs on ITIMER_REAL (pytest-timeout, signal method). The timer is
# stopped while a test waits for a build or builds, because a build on a loaded two-core machine
# took over 30 minutes and cannot loop, and restarted afterwards with the time that was left.
@contextmanager
def limit_paused():
    remaining, _ = signal.getitimer(signal.ITIMER_REAL)
    if remaining:
        signal.setitimer(signal.ITIMER_REAL, 0)
    try:
        yield
    finally:
        if remaining:
            signal.setitimer(signal.ITIMER_REAL, remaining)


def shared_build(self, *args, **kwargs):
    with limit_paused():
        return locked_build(self, *args, **kwargs)


def locked_build(self, *args, **kwargs):
    bound = _build_signature.bind(self, *args, **kwargs)
    bound.apply_defaults()
    arguments = bound.arguments
    folder = build_folder(arguments["build_dir"])
    arguments["build_dir"] = folder
    if COVERAGE:
        arguments["build_args"] = list(arguments["build_args"]) + COVERAGE_ARGS
    with locked(folder):
        stamp = build_stamp(arguments)
        stamp_file = folder / "runner.stamp"
        binary = folder / str(arguments["hdl_toplevel"])
        if binary.exists() and stamp_file.exists() and stamp_file.read_text() == stamp:
            # The runner takes its settings from build(), so build() runs without its commands
            self._execute = lambda *_args, **_kwargs: None
            try:
                _original_build(*bound.args, **bound.kwargs)
            finally:
                del self._execute
            return None
        if stamp_file.exists():
            stamp_file.unlink()
        _original_build(*bound.args, **bound.kwargs)
        stamp_file.write_text(stamp)
    return None


def safe_name(text):
    return re.sub(r"[^\w.-]+", "_", text).strip("_")


def current_test():
    return os.environ.get("PYTEST_CURRENT_TEST", "outside_pytest").rsplit(" ", 1)[0]


_runs = {}

# RUN SEED
# The top-level runner passes its own seed (dv/top/runner.py). The unit benches take the run seed
# of UARU_SEED only for their initial state, since their stimulus seeds are their own.
VERILATOR_SEED = "+verilator+seed+"


def unit_verilator_seed():
    text = os.environ.get("UARU_SEED", "").strip()
    if not text:
        return 1
    seed = int(text)
    if not 1 <= seed < 2**31:
        raise ValueError(f"UARU_SEED must be from 1 to {2**31 - 1}, not {seed}")
    return seed


def shared_test(self, *args, **kwargs):
    bound = _test_signature.bind(self, *args, **kwargs)
    bound.apply_defaults()
    arguments = bound.arguments
    if arguments["build_dir"] is not None:
        arguments["build_dir"] = build_folder(arguments["build_dir"])
    build_dir = Path(arguments["build_dir"] or self.build_dir)

    # Tests that share a build folder get their own run folder and results file.
    test_dir = Path(arguments["test_dir"]).resolve() if arguments["test_dir"] else build_dir
    label = safe_name(current_test())
    if build_folder(test_dir) == build_dir:
        test_dir = build_dir / "runs" / label
        arguments["test_dir"] = test_dir
        if arguments["results_xml"] is not None:
            arguments["results_xml"] = str(test_dir / Path(arguments["results_xml"]).name)
    test_dir.mkdir(parents=True, exist_ok=True)

    # Initial-state seed of every simulation that names none, so that each log shows it
    if not any(str(arg).startswith(VERILATOR_SEED) for arg in arguments["plusargs"]):
        arguments["plusargs"] = list(arguments["plusargs"]) + [f"{VERILATOR_SEED}{unit_verilator_seed()}"]

    if not COVERAGE:
        return _original_test(*bound.args, **bound.kwargs)

    # Coverage data of every simulation, listed before the run so that a missing file is seen
    COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
    name = f"{label}.{arguments['hdl_toplevel']}"
    _runs[name] = _runs.get(name, 0) + 1
    data = COVERAGE_DATA / f"{name}.{_runs[name]}.dat"
    if data.exists():
        data.unlink()
    arguments["plusargs"] = list(arguments["plusargs"]) + [f"+verilator+coverage+file+{data}"]
    with open(COVERAGE_DATA / "expected.txt", "a") as expected:
        expected.write(f"{data.name}\n")
    results = _original_test(*bound.args, **bound.kwargs)
    if not data.exists():
        pytest.fail(f"the simulation wrote no coverage data to {data}")
    return results


cocotb_runner.Verilator.build = shared_build
cocotb_runner.Verilator.test = shared_test

# The runner sizes each C++ compile by the machine's core count. It takes the cores this process
# may run on instead, so a run pinned with taskset starts no more compile jobs than it has cores.
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = max(1, min(cocotb_runner.MAX_PARALLEL_BUILD_JOBS,
                                                   len(os.sched_getaffinity(0))))


def pytest_collection_modifyitems(session, config, items):
    positions = {}
    ranks = {}
    for item in items:
        file = item.nodeid.split("::")[0]
        positions[file] = positions.get(file, -1) + 1
        ranks[item.nodeid] = rank(item.nodeid, positions[file])
    items.sort(key=lambda item: ranks[item.nodeid])

    # The full-size limit applies only where a per-test limit is set, as in make test
    full_size_timeout = float(config.getini("full_size_timeout"))
    if config.getoption("timeout", None) and full_size_timeout > 0:
        for item in items:
            if item.nodeid in FULL_SIZE_BUILD:
                item.add_marker(pytest.mark.timeout(full_size_timeout))
