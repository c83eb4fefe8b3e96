"""Unit test of iv_frontend (Wishbone front end) with behavioural neighbours,
at the default parameters and at a small configuration."""
import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
UNIT = Path(__file__).resolve().parent
# Every cocotb test of frontend_tb but the saturation preset, which runs in a
# build without the bound checker.
MAIN_TESTS = [
    "test_reset_values", "test_field_positions", "test_register_access", "test_command_push",
    "test_err_decode", "test_window_lock", "test_channel_irq", "test_global_counters",
    "test_counter_saturation", "test_pool_window", "test_cyc_drop", "test_random_traffic",
    "test_reset_in_operation", "test_cocotbext_wishbone_master", "test_fifo_corr",
    "test_ecc_last_sources", "test_push_structure", "test_data_store_counters",
    "test_store_busy_stall",
]

CONFIGS = [
    # channels, nreg, slice, fifo_depth, scrub_interval
    (8, 512, 16, 4, 64),
    (3, 256, 5, 2, 1000),
]


def frontend_sources(with_checker=True):
    sources = [RTL / "iv_pkg.sv", RTL / "iv_tmr_reg.sv", RTL / "iv_secded_enc.sv", RTL / "iv_fe_sat_counter.sv",
               RTL / "iv_frontend.sv", UNIT / "tb_frontend.sv"]
    if with_checker:
        sources[-1:-1] = iv_runner.checkers("iv_frontend")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a run that lost tests
    must not pass as a smaller success."""
    # The same build root as iv_runner.run, so another run's results never count.
    build_root = Path(os.environ.get("IV_BUILD_ROOT", iv_runner.ROOT / "build"))
    results = sorted((build_root / build_name).glob("*.result.xml"),
                     key=lambda path: path.stat().st_mtime)
    assert results, f"no cocotb results in build/{build_name}"
    return results[-1].read_text().count("<testcase ")


@pytest.mark.parametrize("channels,nreg,slice_steps,fifo_depth,scrub_interval", CONFIGS)
def test_frontend(channels, nreg, slice_steps, fifo_depth, scrub_interval):
    name = f"unit_frontend_c{channels}_n{nreg}"
    iv_runner.run(
        name,
        "tb_frontend",
        frontend_sources(),
        "frontend_tb",
        parameters={"CHANNELS": channels, "NREG": nreg, "SLICE": slice_steps,
                    "FIFO_DEPTH": fifo_depth, "SCRUB_INTERVAL": scrub_interval},
        seed=900 + channels,
        plusargs=(f"+channels={channels}", f"+nreg={nreg}", f"+slice={slice_steps}",
                  f"+fifo_depth={fifo_depth}", f"+scrub_interval={scrub_interval}"),
        testcase=MAIN_TESTS,
    )
    assert cocotb_tests_run(name) == len(MAIN_TESTS)


@pytest.mark.parametrize("channels,nreg,slice_steps,fifo_depth,scrub_interval", CONFIGS)
def test_frontend_fifo_corr_saturation(channels, nreg, slice_steps, fifo_depth, scrub_interval):
    # The count is preset through the simulator, which the bound checker's
    # own count of the FIFO reports would flag, so this build leaves it out.
    name = f"unit_frontend_sat_c{channels}_n{nreg}"
    iv_runner.run(
        name,
        "tb_frontend",
        frontend_sources(with_checker=False),
        "frontend_tb",
        parameters={"CHANNELS": channels, "NREG": nreg, "SLICE": slice_steps,
                    "FIFO_DEPTH": fifo_depth, "SCRUB_INTERVAL": scrub_interval},
        seed=950 + channels,
        plusargs=(f"+channels={channels}", f"+nreg={nreg}", f"+slice={slice_steps}",
                  f"+fifo_depth={fifo_depth}", f"+scrub_interval={scrub_interval}"),
        testcase=["test_fifo_corr_saturation"],
    )
    assert cocotb_tests_run(name) == 1
