"""Unit test of iv_group_checker: start verdicts against the reference model
over random and edge candidates, windows, locks, older reservations and the
pool-window query."""
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
UNIT = Path(__file__).resolve().parent


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a filter that matched
    nothing must not pass as an empty success."""
    results = sorted((iv_runner.ROOT / "build" / build_name).glob("*.result.xml"),
                     key=lambda path: path.stat().st_mtime)
    assert results, f"no cocotb results in build/{build_name}"
    return results[-1].read_text().count("<testcase ")


def checker_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_tmr_reg.sv", RTL / "iv_group_checker.sv"]
    for checker in ("iv_tmr_reg_checker.sv", "iv_group_checker_checker.sv"):
        if (RTL / "sva" / checker).exists():
            sources.append(RTL / "sva" / checker)
    sources.append(UNIT / "tb_group_checker.sv")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


@pytest.mark.parametrize("channels,nreg", [(8, 512), (8, 256), (8, 1024), (3, 512)])
def test_group_checker(channels, nreg):
    iv_runner.run(
        f"unit_group_checker_c{channels}_n{nreg}",
        "tb_group_checker",
        checker_sources(),
        "group_checker_tb",
        parameters={"CHANNELS": channels, "NREG": nreg},
        seed=300 + channels + nreg,
    )
    assert cocotb_tests_run(f"unit_group_checker_c{channels}_n{nreg}") == 4
