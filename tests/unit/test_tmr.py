"""Unit test of iv_tmr_reg: majority vote, one-cycle repair, enable."""
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a filter that matched
    nothing must not pass as an empty success."""
    results = sorted(iv_runner.build_dir(build_name).glob("*.result.xml"),
                     key=lambda path: path.stat().st_mtime)
    assert results, f"no cocotb results in build/{build_name}"
    return results[-1].read_text().count("<testcase ")


def tmr_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_tmr_reg.sv"]
    sources += iv_runner.checkers("iv_tmr_reg")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


@pytest.mark.parametrize("width,reset_value", [(1, 1), (16, 0x5A3C), (48, 0x8000_0000_0001)])
def test_tmr(width, reset_value):
    iv_runner.run(
        f"unit_tmr_w{width}",
        "iv_tmr_reg",
        tmr_sources(),
        "tmr_tb",
        parameters={"WIDTH": width, "RESET_VALUE": reset_value},
        seed=11 + width,
    )
    assert cocotb_tests_run(f"unit_tmr_w{width}") == 5
