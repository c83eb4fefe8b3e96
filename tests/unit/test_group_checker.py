"""Unit test of iv_group_checker: start verdicts against the bench's reference
of the start checks over random and edge candidates, windows, locks, active
commands and older reservations presented as FIFO heads, the pool-window
query, and checks cancelled by dirty heads, stale or odd tail registers and
an odd candidate register. Configurations with the same parameters differ in
the seeds of the random tests (stimulus_seed)."""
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


def checker_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_tmr_reg.sv", RTL / "iv_group_checker.sv"]
    sources += iv_runner.checkers("iv_tmr_reg", "iv_group_checker")
    sources.append(UNIT / "tb_group_checker.sv")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


# (channels, nreg, seed, stimulus_seed): the seed sets the random initial
# flop values, stimulus_seed offsets the random tests' seeds.
@pytest.mark.parametrize("channels,nreg,seed,stimulus_seed", [
    (8, 512, 820, 1000), (8, 256, 564, 1000), (8, 1024, 1332, 1000), (3, 512, 815, 1000),
    (8, 512, 837, 0), (8, 1024, 1349, 0), (3, 512, 832, 0)])
def test_group_checker(channels, nreg, seed, stimulus_seed):
    name = f"unit_group_checker_c{channels}_n{nreg}_st{stimulus_seed}"
    iv_runner.run(
        name,
        "tb_group_checker",
        checker_sources(),
        "group_checker_tb",
        parameters={"CHANNELS": channels, "NREG": nreg},
        seed=seed,
        plusargs=[f"+stimulus_seed={stimulus_seed}"],
    )
    assert cocotb_tests_run(name) == 7
