"""Unit test of iv_cmd_fifo at every supported depth: level, full and empty
against a Python queue, ignored push and pop, a push kept in a flush cycle,
SECDED correction of the payload and of the head register, write-back of a
corrected head into the head register, one correction report per corrected
entry."""
import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
# Unrolling the Hsiao column loops lets Verilator fold them to constants; the
# rolled loops simulate about forty times slower.
FAST_SECDED = ("--unroll-count", "300", "--unroll-stmts", "100000")


def cocotb_tests_run(build_name):
    """Number of cocotb tests in the run's results: a filter that matched
    nothing must not pass as an empty success."""
    # The same build root as iv_runner.run, so results of another run (or a
    # stale one) are never counted.
    build_dir = Path(os.environ.get("IV_BUILD_ROOT", iv_runner.ROOT / "build")) / build_name
    results = sorted(build_dir.glob("*.result.xml"), key=lambda path: path.stat().st_mtime)
    assert results, f"no cocotb results in {build_name}"
    return results[-1].read_text().count("<testcase ")


def fifo_sources(with_checkers=True):
    sources = [RTL / name for name in (
        "iv_pkg.sv", "iv_tmr_reg.sv", "iv_secded_enc.sv", "iv_secded_dec.sv", "iv_cmd_fifo.sv")]
    if with_checkers:
        sources += iv_runner.checkers("iv_tmr_reg", "iv_cmd_fifo")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


@pytest.mark.parametrize("depth", [2, 4, 8])
def test_cmd_fifo(depth):
    iv_runner.run(
        f"unit_cmd_fifo_d{depth}",
        "iv_cmd_fifo",
        fifo_sources(),
        "cmd_fifo_tb",
        parameters={"FIFO_DEPTH": depth},
        seed=100 + depth,
        testcase=["random_traffic", "single_bit_flips_corrected", "double_bit_flip_detected",
                  "push_during_flush_kept"],
        build_args=FAST_SECDED,
    )
    assert cocotb_tests_run(f"unit_cmd_fifo_d{depth}") == 4


HEAD_WRITE_BACK_TESTS = [
    "head_single_upset_written_back",
    "behind_head_upset_repaired_at_head",
    "head_upset_popped_or_flushed_not_written_back",
    "head_double_upset_not_written_back",
]


@pytest.mark.parametrize("depth", [2, 4, 8])
def test_cmd_fifo_head_write_back(depth):
    # A correctable head is written back into the head register in the next cycle,
    # unless popped or flushed; uncorrectable words are never rewritten.
    iv_runner.run(
        f"unit_cmd_fifo_wb_d{depth}",
        "iv_cmd_fifo",
        fifo_sources(),
        "cmd_fifo_tb",
        parameters={"FIFO_DEPTH": depth},
        seed=300 + depth,
        testcase=HEAD_WRITE_BACK_TESTS,
        build_args=FAST_SECDED,
    )
    assert cocotb_tests_run(f"unit_cmd_fifo_wb_d{depth}") == len(HEAD_WRITE_BACK_TESTS)


@pytest.mark.parametrize("depth", [2, 8])
def test_cmd_fifo_ignored_requests(depth):
    # Push while full and pop while empty are protocol errors that the bound
    # checker asserts against, so this build leaves the checkers out.
    iv_runner.run(
        f"unit_cmd_fifo_ignored_d{depth}",
        "iv_cmd_fifo",
        fifo_sources(with_checkers=False),
        "cmd_fifo_tb",
        parameters={"FIFO_DEPTH": depth},
        seed=200 + depth,
        testcase=["push_full_pop_empty_ignored"],
        build_args=FAST_SECDED,
    )
    assert cocotb_tests_run(f"unit_cmd_fifo_ignored_d{depth}") == 1


@pytest.mark.parametrize("depth", [2, 4, 8])
def test_cmd_fifo_corrected_report(depth):
    # Each entry corrected at the head is reported once on fifo_fe_corrected_o
    # (the front end's FIFO_CORR count); double-bit entries and flushed ones are not.
    iv_runner.run(
        f"unit_cmd_fifo_corr_d{depth}",
        "iv_cmd_fifo",
        fifo_sources(),
        "cmd_fifo_tb",
        parameters={"FIFO_DEPTH": depth},
        seed=400 + depth,
        testcase=["corrected_entries_reported_once"],
        build_args=FAST_SECDED,
    )
    assert cocotb_tests_run(f"unit_cmd_fifo_corr_d{depth}") == 1
