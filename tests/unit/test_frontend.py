"""Unit test of iv_frontend (Wishbone front end) with behavioural neighbours,
at the default parameters and at a small configuration."""
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
UNIT = Path(__file__).resolve().parent
COCOTB_TESTS = 14

CONFIGS = [
    # channels, nreg, slice, fifo_depth, scrub_interval
    (8, 512, 16, 4, 64),
    (3, 256, 5, 2, 1000),
]


def frontend_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_tmr_reg.sv", RTL / "iv_secded_enc.sv", RTL / "iv_fe_sat_counter.sv",
               RTL / "iv_frontend.sv", RTL / "sva" / "iv_frontend_checker.sv",
               UNIT / "tb_frontend.sv"]
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a run that lost tests
    must not pass as a smaller success."""
    results = sorted((iv_runner.ROOT / "build" / build_name).glob("*.result.xml"),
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
    )
    assert cocotb_tests_run(name) == COCOTB_TESTS
