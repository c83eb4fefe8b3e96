"""Unit test of iv_scheduler with the real iv_group_checker and behavioural
models of the command FIFOs, access sequencer, lane datapath, gather/scatter
unit and write queue. Two variants per parameter set: aborts and flags as
the integrated design gives them, and from either source for any command
(cross_source), each with its own test seeds (stimulus_seed)."""
import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
UNIT = Path(__file__).resolve().parent


def build_root():
    return Path(os.environ.get("IV_BUILD_ROOT", iv_runner.ROOT / "build"))


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a filter that matched
    nothing must not pass as an empty success."""
    results = sorted((build_root() / build_name).glob("*.result.xml"),
                     key=lambda path: path.stat().st_mtime)
    assert results, f"no cocotb results in {build_root() / build_name}"
    return results[-1].read_text().count("<testcase ")


def scheduler_sources():
    sources = [RTL / name for name in (
        "iv_pkg.sv", "iv_tmr_reg.sv", "iv_group_checker.sv", "iv_scheduler.sv")]
    sources += iv_runner.checkers("iv_tmr_reg", "iv_group_checker", "iv_scheduler")
    sources.append(UNIT / "tb_scheduler.sv")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


# cross_source 1 runs with stimulus_seed 1000, 0 with 0; the seed sets the
# random initial flop values.
@pytest.mark.parametrize("channels,nreg,slice_steps,cross_source", [
    (8, 512, 16, 1), (4, 256, 4, 1), (8, 512, 16, 0), (4, 256, 4, 0)])
def test_scheduler(channels, nreg, slice_steps, cross_source):
    name = f"unit_scheduler_c{channels}_n{nreg}_s{slice_steps}_x{cross_source}"
    iv_runner.run(
        name,
        "tb_scheduler",
        scheduler_sources(),
        "scheduler_tb",
        parameters={"CHANNELS": channels, "NREG": nreg, "SLICE": slice_steps},
        seed=700 + channels + slice_steps + 13 * (1 - cross_source),
        plusargs=[f"+stimulus_seed={1000 * cross_source}", f"+cross_source={cross_source}"],
    )
    assert cocotb_tests_run(name) == 14
