"""Unit test of iv_scheduler with the real iv_group_checker and behavioural
models of the command FIFOs, access sequencer, lane datapath and write queue."""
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


def scheduler_sources():
    sources = [RTL / name for name in (
        "iv_pkg.sv", "iv_tmr_reg.sv", "iv_group_checker.sv", "iv_scheduler.sv")]
    for checker in ("iv_tmr_reg_checker.sv", "iv_group_checker_checker.sv",
                    "iv_scheduler_checker.sv"):
        if (RTL / "sva" / checker).exists():
            sources.append(RTL / "sva" / checker)
    sources.append(UNIT / "tb_scheduler.sv")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


@pytest.mark.parametrize("channels,nreg,slice_steps", [(8, 512, 16), (4, 256, 4)])
def test_scheduler(channels, nreg, slice_steps):
    iv_runner.run(
        f"unit_scheduler_c{channels}_n{nreg}_s{slice_steps}",
        "tb_scheduler",
        scheduler_sources(),
        "scheduler_tb",
        parameters={"CHANNELS": channels, "NREG": nreg, "SLICE": slice_steps},
        seed=700 + channels + slice_steps,
    )
    assert cocotb_tests_run(f"unit_scheduler_c{channels}_n{nreg}_s{slice_steps}") == 9
