"""Unit test of iv_write_queue: order, write and no-write entries, credits,
retire, write and flag events, full queue under random grant patterns, the
gather/scatter unit's second input."""
import sys
from pathlib import Path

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


def write_queue_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_tmr_reg.sv", RTL / "iv_write_queue.sv"]
    sources += iv_runner.checkers("iv_write_queue")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def test_write_queue():
    iv_runner.run("unit_write_queue", "iv_write_queue", write_queue_sources(), "write_queue_tb",
                  seed=400)
    assert cocotb_tests_run("unit_write_queue") == 7
