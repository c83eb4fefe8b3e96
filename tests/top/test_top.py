"""Top-level tests of iron_vector through Wishbone against the reference model.

Each function builds its own copy of the top (a build folder holds one
running simulation at a time) and runs a group of cocotb tests. The
parameters a group is built with also reach the testbench (tb_env reads
them and checks them against the PARAMS register).
"""
import json
import sys
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
# The cocotb runner hands the simulator this process's sys.path as PYTHONPATH
# (it replaces any PYTHONPATH given to it), so the testbench modules and the
# model must be importable from here.
sys.path[:0] = [str(TOP_DIR), str(TOP_DIR.parent)]
import iv_runner  # noqa: E402
from tb_env import PARAMS_ENV  # noqa: E402

# The second parameter set: few channels, the largest pool, short slices,
# shallow FIFOs and the shortest scrub interval.
SECOND_PARAMS = {"CHANNELS": 3, "NREG": 1024, "SLICE": 5, "FIFO_DEPTH": 2, "SCRUB_INTERVAL": 16}

# group: (cocotb module, tests, parameters)
GROUPS = {
    "directed": ("top_tb", ["test_smoke", "test_cocotbext_wishbone_master", "test_kernels_int8",
                            "test_kernels_int16"], {}),
    "bad_input_corners": ("top_tb", ["test_rejections", "test_bus_errors",
                                     "test_preempted_writer_and_waiting_reader",
                                     "test_double_bit_upset_in_dot_operand",
                                     "test_reset_with_eight_commands_in_flight",
                                     "test_waiting_reader_not_overtaken",
                                     "test_bus_requests_around_reset"], {}),
    "random": ("top_tb", ["test_random_seed1", "test_random_seed2"], {}),
    "targets": ("top_tb", ["test_latency_targets", "test_slice_wait_and_scrub_sweep"], {}),
    "gather_scatter": ("gs_tb", ["test_gather_directed", "test_scatter_directed",
                                 "test_gs_concurrent", "test_gs_preempted_with_waiting_reader",
                                 "test_gs_double_bit_upsets", "test_gs_flag_irq",
                                 "test_gs_latency_targets",
                                 "test_slice_wait_with_gather_scatter"], {}),
    "second_params": ("params_tb", ["test_params_kernels_int8", "test_params_kernels_int16",
                                    "test_params_random", "test_params_gs_latency_targets",
                                    "test_params_latency_targets"],
                      SECOND_PARAMS),
    "status_poll": ("status_poll_tb", ["test_status_state_vs_fifo_level"], {}),
    "status_poll_second": ("status_poll_tb", ["test_status_state_vs_fifo_level"], SECOND_PARAMS),
    "window_bound": ("window_bound_tb", ["test_window_bound_scatter", "test_window_bound_gather",
                                         "test_window_bound_random_mix"], {}),
    "window_bound_second": ("window_bound_tb", ["test_window_bound_scatter",
                                                "test_window_bound_gather",
                                                "test_window_bound_random_mix"], SECOND_PARAMS),
}


@pytest.mark.parametrize("group", list(GROUPS))
def test_top(group, monkeypatch):
    module, tests, parameters = GROUPS[group]
    monkeypatch.setenv(PARAMS_ENV, json.dumps(parameters))
    iv_runner.run(
        name=f"top_{group}",
        toplevel="iron_vector",
        sources=iv_runner.sim_sources(),
        test_module=module,
        parameters=parameters,
        seed=1,
        testcase=tests,
        test_dir=TOP_DIR,
    )
