"""Unit test of iv_lane_dp: every operation on both element widths against
the reference model, full-length dot products against NumPy, tail merge,
poisoned steps, accumulator upsets corrected, counted or aborting."""
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
# Unrolling the Hsiao column loops lets Verilator fold them to constants; the
# rolled loops simulate about forty times slower.
FAST_SECDED = ("--unroll-count", "300", "--unroll-stmts", "100000")


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a filter that matched
    nothing must not pass as an empty success."""
    build_dir = Path(os.environ.get("IV_BUILD_ROOT", iv_runner.ROOT / "build")) / build_name
    results = sorted(build_dir.glob("*.result.xml"), key=lambda path: path.stat().st_mtime)
    assert results, f"no cocotb results in {build_dir}"
    return results[-1].read_text().count("<testcase ")


def lane_dp_sources():
    sources = [RTL / name for name in (
        "iv_pkg.sv", "iv_tmr_reg.sv", "iv_secded_enc.sv", "iv_simd_mul.sv", "iv_lane_dp.sv")]
    sources += iv_runner.checkers("iv_tmr_reg", "iv_lane_dp")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def test_lane_dp():
    iv_runner.run("unit_lane_dp", "iv_lane_dp", lane_dp_sources(), "lane_dp_tb",
                  parameters={"CHANNELS": 8}, seed=600, build_args=FAST_SECDED)
    assert cocotb_tests_run("unit_lane_dp") == 6
