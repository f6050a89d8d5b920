import sys
from pathlib import Path

import pytest

from runner import run_top

GATE = Path(__file__).resolve().parents[1] / "gate"

# Verilator seeds its random initial state with 1 unless told otherwise, as every other test does
INIT_SEEDS = [3, 5, 6, 17, 257, 4099, 65521, 1000003]


@pytest.mark.parametrize("init_seed", INIT_SEEDS)
def test_gate_scenario_random_init(init_seed):
    if str(GATE) not in sys.path:
        sys.path.insert(0, str(GATE))
    run_top("small", "cocotb_gate", "gate_routes_and_keys", plusargs=[f"+verilator+seed+{init_seed}"])
