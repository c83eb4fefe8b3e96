"""Unit test of iv_access_seq: read streams of every operation kind, slices
and preload switching, reports, write-queue credits, aborts and the
gather/scatter hand-over."""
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
    assert results, f"no cocotb results in {build_name}"
    return results[-1].read_text().count("<testcase ")


def access_seq_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_tmr_reg.sv", RTL / "iv_access_seq.sv"]
    sources += iv_runner.checkers("iv_access_seq")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


@pytest.mark.parametrize("slice_steps", [16, 4, 1])
def test_access_seq(slice_steps):
    iv_runner.run(f"unit_access_seq_s{slice_steps}", "iv_access_seq", access_seq_sources(),
                  "access_seq_tb", parameters={"SLICE": slice_steps}, seed=500 + slice_steps)
    assert cocotb_tests_run(f"unit_access_seq_s{slice_steps}") == 10
