"""Unit tests of the pool: iv_pool alone at every supported size (all six
SRAM macro models), the pool subsystem (zeroize, fix queue, scrubber, port
arbiter, pool) for zeroize and the in-place race, and the macro models
themselves against the datasheet's operation table."""
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

ROOT = iv_runner.ROOT
RTL = ROOT / "rtl"
UNIT = Path(__file__).resolve().parent
MODELS = ROOT / "tests" / "sram_models"
MACROS = [
    "RM_IHPSG13_1P_256x64_c2_bm_bist", "RM_IHPSG13_1P_256x8_c3_bm_bist",
    "RM_IHPSG13_1P_512x64_c2_bm_bist", "RM_IHPSG13_1P_512x8_c3_bm_bist",
    "RM_IHPSG13_1P_1024x64_c2_bm_bist", "RM_IHPSG13_1P_1024x8_c2_bm_bist",
]

POOL_TESTS = ["pool_write_read_latency", "pool_single_flips_corrected",
              "pool_double_flips_detected", "pool_stale_flag", "pool_reset_in_flight"]
SIZE_TESTS = ["pool_write_read_latency", "pool_single_flips_corrected"]
SUBSYS_TESTS = ["subsys_zeroize", "subsys_fix_race"]


def with_checkers(units, sources):
    sources += iv_runner.checkers(*units)
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def pool_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_secded_dec.sv", RTL / "iv_sram_wrap.sv",
               RTL / "iv_pool.sv", MODELS / "iv_sram_model_core.sv"]
    sources += [MODELS / f"{macro}.sv" for macro in MACROS]
    return with_checkers(["iv_pool"], sources)


def subsys_sources():
    units = ["iv_zeroize", "iv_fix_queue", "iv_scrubber", "iv_port_arb"]
    sources = pool_sources() + [RTL / f"{unit}.sv" for unit in units]
    sources.append(UNIT / "pool_subsys_bench.sv")
    return with_checkers(units, sources)


def run_counted(name, toplevel, sources, tests, **options):
    """Run the named cocotb tests and fail unless every one of them ran."""
    iv_runner.run(name, toplevel, sources, "pool_tb", testcase=tests, test_dir=UNIT, **options)
    build_dir = Path(os.environ.get("IV_BUILD_ROOT", ROOT / "build")) / name
    results = sorted(build_dir.glob("*.result.xml"), key=lambda p: p.stat().st_mtime)
    assert results, f"no results file in {build_dir}"
    ran = {case.get("name") for case in ElementTree.parse(results[-1]).getroot().iter("testcase")}
    missing = set(tests) - ran
    assert not missing, f"tests that did not run: {sorted(missing)}"


def test_pool():
    run_counted("unit_pool", "iv_pool", pool_sources(), POOL_TESTS,
                parameters={"NREG": 512}, seed=51)


@pytest.mark.parametrize("nreg", [256, 1024])
def test_pool_sizes(nreg):
    run_counted(f"unit_pool_{nreg}", "iv_pool", pool_sources(), SIZE_TESTS,
                parameters={"NREG": nreg}, seed=52)


@pytest.mark.parametrize("macro", ["RM_IHPSG13_1P_256x8_c3_bm_bist",
                                   "RM_IHPSG13_1P_1024x64_c2_bm_bist"])
def test_sram_model(macro):
    sources = [MODELS / "iv_sram_model_core.sv", MODELS / f"{macro}.sv"]
    run_counted(f"unit_sram_model_{macro.split('_')[3]}", macro, sources, ["model_operation_table"],
                seed=54)


def test_pool_subsystem():
    run_counted("unit_pool_subsys", "pool_subsys_bench", subsys_sources(), SUBSYS_TESTS,
                parameters={"NREG": 512, "SCRUB_INTERVAL": 64}, seed=53)
