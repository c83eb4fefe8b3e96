"""Unit test of iv_fix_queue: write-back, the stale-word race, full-queue drop."""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
UNIT = Path(__file__).resolve().parent


def fix_queue_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_fix_queue.sv"]
    sources += iv_runner.checkers("iv_fix_queue")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def test_fix_queue():
    iv_runner.run(
        "unit_fix_queue",
        "iv_fix_queue",
        fix_queue_sources(),
        "fix_queue_tb",
        seed=4,
        test_dir=UNIT,
    )
