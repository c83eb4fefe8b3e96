"""Top-level tests of iron_vector through Wishbone against the reference model.

Each function builds its own copy of the top (a build folder holds one
running simulation at a time) and runs a group of cocotb tests from top_tb.
"""
import sys
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
# The cocotb runner hands the simulator this process's sys.path as PYTHONPATH
# (it replaces any PYTHONPATH given to it), so the testbench modules and the
# model must be importable from here.
sys.path[:0] = [str(TOP_DIR), str(TOP_DIR.parent)]
import iv_runner  # noqa: E402

GROUPS = {
    "directed": ["test_smoke", "test_cocotbext_wishbone_master", "test_kernels_int8",
                 "test_kernels_int16"],
    "bad_input_corners": ["test_rejections", "test_bus_errors",
                          "test_preempted_writer_and_waiting_reader",
                          "test_double_bit_upset_in_dot_operand",
                          "test_reset_with_eight_commands_in_flight",
                          "test_waiting_reader_not_overtaken",
                          "test_bus_requests_around_reset"],
    "random": ["test_random_seed1", "test_random_seed2"],
    "targets": ["test_latency_targets", "test_slice_wait_and_scrub_sweep"],
}


@pytest.mark.parametrize("group", list(GROUPS))
def test_top(group):
    iv_runner.run(
        name=f"top_{group}",
        toplevel="iron_vector",
        sources=iv_runner.sim_sources(),
        test_module="top_tb",
        seed=1,
        testcase=GROUPS[group],
        test_dir=TOP_DIR,
    )
