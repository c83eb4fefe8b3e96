"""Unit test of iv_port_arb: per-cycle priority rules and the starvation bounds
with behavioural requesters."""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
UNIT = Path(__file__).resolve().parent


def port_arb_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_port_arb.sv"]
    sources += iv_runner.checkers("iv_port_arb")
    sources.append(UNIT / "port_arb_bench.sv")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def test_port_arb():
    iv_runner.run(
        "unit_port_arb",
        "port_arb_bench",
        port_arb_sources(),
        "port_arb_tb",
        seed=6,
        test_dir=UNIT,
    )
