"""Corner benches of sram_edac (edac_corner_tb) against its reference model
and the asynchronous SRAM model, on the main tests' bench and sources."""
import json
import sys
from pathlib import Path

import pytest

EDAC_DIR = Path(__file__).resolve().parent
sys.path[:0] = [str(EDAC_DIR), str(EDAC_DIR.parent)]
import iv_runner  # noqa: E402
from edac_env import MODEL_W, PARAMS_ENV  # noqa: E402
from test_sram_edac import sources  # noqa: E402

# group: (tests, parameters, cocotb and random-state seed)
GROUPS = {
    "depth4": (["test_read_result_waits_in_slot", "test_scrub_due_at_idle_boundary"],
               {"ADDR_W": 10, "BANKS": 2, "WBUF_DEPTH": 4}, 4),
}


@pytest.mark.parametrize("group", GROUPS)
def test_sram_edac_corners(group, monkeypatch):
    tests, parameters, seed = GROUPS[group]
    monkeypatch.setenv(PARAMS_ENV, json.dumps(parameters))
    iv_runner.run(
        name=f"sram_edac_corners_{group}",
        toplevel="sram_edac_bench",
        sources=sources(),
        test_module="edac_corner_tb",
        parameters={**parameters, "MODEL_W": MODEL_W},
        seed=seed,
        testcase=tests,
        test_dir=EDAC_DIR,
    )
