"""Unit test of iv_scrubber in the pool subsystem: sweep period under load,
due-to-grant bound, error logging, enable."""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
UNIT = Path(__file__).resolve().parent
MODELS = iv_runner.ROOT / "tests" / "sram_models"
MACRO_SIZES = ["256x64_c2", "256x8_c3", "512x64_c2", "512x8_c3", "1024x64_c2", "1024x8_c2"]
UNITS = ["iv_sram_wrap", "iv_pool", "iv_zeroize", "iv_fix_queue", "iv_scrubber", "iv_port_arb"]


def scrubber_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_secded_dec.sv"]
    sources += [RTL / f"{unit}.sv" for unit in UNITS]
    sources.append(MODELS / "iv_sram_model_core.sv")
    sources += [MODELS / f"RM_IHPSG13_1P_{size}_bm_bist.sv" for size in MACRO_SIZES]
    sources.append(UNIT / "pool_subsys_bench.sv")
    # iv_sram_wrap has no checker of its own.
    sources += iv_runner.checkers(*[unit for unit in UNITS if unit != "iv_sram_wrap"])
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def test_scrubber():
    iv_runner.run(
        "unit_scrubber",
        "pool_subsys_bench",
        scrubber_sources(),
        "scrubber_tb",
        parameters={"NREG": 512, "SCRUB_INTERVAL": 64},
        seed=64,
        test_dir=UNIT,
    )
