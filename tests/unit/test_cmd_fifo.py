"""Unit test of the command FIFOs with their shared command store
(cmd_store_bench) at every supported depth and at one and eight channels:
levels and heads against Python queues under random push, pop and flush,
the push to an empty FIFO straight into the head register, refill latency
alone and behind push-buffer writes, flushes during refills, store upsets
corrected on refill (single) or raising head_ecc_err (double), head-register
upsets flagged dirty and corrected in place, one FIFO_CORR report per
corrected entry, and pushes into a busy store ignored."""
import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
MODELS = iv_runner.ROOT / "tests" / "sram_models"
BENCH = Path(__file__).resolve().parent / "cmd_store_bench.sv"
# Unrolling the Hsiao column loops lets Verilator fold them to constants; the
# rolled loops simulate about forty times slower.
FAST_SECDED = ("--unroll-count", "300", "--unroll-stmts", "100000")
CHECKED_TESTS = ["random_traffic", "push_to_empty_and_refill_latency", "store_upsets",
                 "head_upsets"]


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a filter that matched
    nothing must not pass as an empty success."""
    build_dir = Path(os.environ.get("IV_BUILD_ROOT", iv_runner.ROOT / "build")) / build_name
    results = sorted(build_dir.glob("*.result.xml"), key=lambda path: path.stat().st_mtime)
    assert results, f"no cocotb results in {build_name}"
    return results[-1].read_text().count("<testcase ")


def store_sources(with_checkers=True):
    sources = [RTL / name for name in (
        "iv_pkg.sv", "iv_tmr_reg.sv", "iv_secded_enc.sv", "iv_secded_dec.sv",
        "iv_store_sram_wrap.sv", "iv_cmd_fifo.sv", "iv_cmd_store.sv")]
    sources += [MODELS / name for name in (
        "iv_sram_model_core.sv", "RM_IHPSG13_1P_64x64_c2_bm_bist.sv",
        "RM_IHPSG13_1P_256x64_c2_bm_bist.sv")]
    sources.append(BENCH)
    if with_checkers:
        sources += iv_runner.checkers("iv_tmr_reg", "iv_cmd_fifo", "iv_cmd_store")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


# (channels, depth): every depth at eight channels (8 x 7 x 2 = 112 rows
# picks the 256 x 64 macro), and one channel alone.
CONFIGS = [(8, 2), (8, 4), (8, 8), (1, 4)]


@pytest.mark.parametrize("channels,depth", CONFIGS)
def test_cmd_fifo(channels, depth):
    name = f"unit_cmd_fifo_c{channels}_d{depth}"
    iv_runner.run(
        name,
        "cmd_store_bench",
        store_sources(),
        "cmd_fifo_tb",
        parameters={"CHANNELS": channels, "FIFO_DEPTH": depth},
        seed=100 + 10 * channels + depth,
        testcase=CHECKED_TESTS,
        build_args=FAST_SECDED,
    )
    assert cocotb_tests_run(name) == len(CHECKED_TESTS)


@pytest.mark.parametrize("depth", [2, 8])
def test_cmd_fifo_busy_push_ignored(depth):
    # A push into a busy store is a protocol error that the bound checkers
    # assert against, so this build leaves them out.
    name = f"unit_cmd_fifo_busy_d{depth}"
    iv_runner.run(
        name,
        "cmd_store_bench",
        store_sources(with_checkers=False),
        "cmd_fifo_tb",
        parameters={"CHANNELS": 8, "FIFO_DEPTH": depth},
        seed=200 + depth,
        testcase=["busy_push_ignored"],
        build_args=FAST_SECDED,
    )
    assert cocotb_tests_run(name) == 1
