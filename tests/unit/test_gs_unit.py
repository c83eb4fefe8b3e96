"""Unit test of iv_gs_unit: gather and scatter results, write-queue entries,
credits, slices and progress, slot counts, aborts, commits held while a pool
window request stands, against the reference model and NumPy, over a few
configurations."""
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
COCOTB_TESTS = 12

CONFIGS = [
    {"CHANNELS": 8, "NREG": 512, "SLICE": 16},
    {"CHANNELS": 3, "NREG": 1024, "SLICE": 5},
    {"CHANNELS": 2, "NREG": 256, "SLICE": 1},
]


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a filter that matched
    nothing must not pass as an empty success."""
    results = sorted(iv_runner.build_dir(build_name).glob("*.result.xml"),
                     key=lambda path: path.stat().st_mtime)
    assert results, f"no cocotb results in {build_name}"
    return results[-1].read_text().count("<testcase ")


def gs_unit_sources():
    units = sorted(path for path in RTL.glob("iv_gs_*.sv") if path.name != "iv_gs_unit.sv")
    sources = [RTL / name for name in ("iv_pkg.sv", "iv_tmr_reg.sv", "iv_secded_enc.sv",
                                       "iv_secded_dec.sv")]
    sources += units + [RTL / "iv_gs_unit.sv"]
    sources += iv_runner.checkers("iv_gs_unit", "iv_tmr_reg")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


@pytest.mark.parametrize("config", CONFIGS,
                         ids=[f"c{c['CHANNELS']}_n{c['NREG']}_s{c['SLICE']}" for c in CONFIGS])
def test_gs_unit(config):
    name = f"unit_gs_unit_c{config['CHANNELS']}_n{config['NREG']}_s{config['SLICE']}"
    seed = 700 + config["SLICE"]
    iv_runner.run(name, "iv_gs_unit", gs_unit_sources(), "gs_unit_tb", parameters=config,
                  seed=seed)
    assert cocotb_tests_run(name) == COCOTB_TESTS
