"""sram_edac against its reference model and the asynchronous SRAM model.

Each entry builds its own copy of the bench (a build folder holds one running
simulation at a time) and runs a group of cocotb tests at one parameter set;
the parameters also reach the testbench, which checks them against PARAMS.
"""
import json
import sys
from pathlib import Path

import pytest

EDAC_DIR = Path(__file__).resolve().parent
# The cocotb runner hands the simulator this process's sys.path as PYTHONPATH.
sys.path[:0] = [str(EDAC_DIR), str(EDAC_DIR.parent)]
import iv_runner  # noqa: E402
from edac_env import MODEL_W, PARAMS_ENV  # noqa: E402

DEFAULTS = {"ADDR_W": 19, "BANKS": 2, "WBUF_DEPTH": 2}
WIDE = {"ADDR_W": 10, "BANKS": 4, "WBUF_DEPTH": 4}
NARROW = {"ADDR_W": 10, "BANKS": 1, "WBUF_DEPTH": 1}

ALL = ["test_register_map", "test_random_traffic", "test_single_bit_upsets",
       "test_double_bit_upsets", "test_counter_saturation", "test_scrub_under_load",
       "test_scrub_policies", "test_write_protection", "test_diagnostics", "test_bank_switching",
       "test_timing_sweep", "test_reset_in_operation", "test_random_initial_state",
       "test_tmr_upsets", "test_write_back_hazards", "test_irq_timing",
       "test_scrub_interval_starvation", "test_short_scrub_intervals",
       "test_reset_cut_read_turnaround"]

# group: (tests, parameters, cocotb and random-state seed). At WBUF_DEPTH = 1
# test_timing_sweep asserts the known back-to-back miss at its exact figure.
GROUPS = {
    "defaults": (ALL, DEFAULTS, 1),
    "wide": (ALL, WIDE, 2),
    "narrow": (ALL, NARROW, 3),
}


def sources():
    return [*iv_runner.file_list("sram_edac_sim.f"), EDAC_DIR / "sram_async_model.sv",
            EDAC_DIR / "sram_edac_bench.sv"]


@pytest.mark.parametrize("group", GROUPS)
def test_sram_edac(group, monkeypatch):
    tests, parameters, seed = GROUPS[group]
    monkeypatch.setenv(PARAMS_ENV, json.dumps(parameters))
    iv_runner.run(
        name=f"sram_edac_{group}",
        toplevel="sram_edac_bench",
        sources=sources(),
        test_module="edac_tb",
        parameters={**parameters, "MODEL_W": MODEL_W},
        seed=seed,
        testcase=tests,
        test_dir=EDAC_DIR,
    )
