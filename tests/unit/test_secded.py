"""Unit test of the Hsiao (72,64) encoder and decoder against tests/model/hsiao.py."""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import iv_runner  # noqa: E402

RTL = iv_runner.ROOT / "rtl"
UNIT = Path(__file__).resolve().parent


def secded_sources():
    sources = [RTL / "iv_pkg.sv", RTL / "iv_secded_enc.sv", RTL / "iv_secded_dec.sv"]
    # The encoder and decoder are combinational and have no bound checker;
    # the bench compares them with the Python Hsiao code.
    sources.append(UNIT / "secded_bench.sv")
    for path in sources:
        assert path.exists(), f"missing source {path}"
    return sources


def test_secded():
    iv_runner.run(
        "unit_secded",
        "secded_bench",
        secded_sources(),
        "secded_tb",
        seed=72,
        test_dir=UNIT,
    )
