"""Fault-tolerance tests of iron_vector at the top level: TMR and command
FIFO upsets (fault_tb), upsets in the command store, the gather/scatter
queues and the dot accumulators (store_tb). The two-copy group runs with
Verilator's error limit raised, so an assertion that a double upset breaks
reports and the run goes on; every assertion reported must be one listed here
with its reason."""
import os
import re
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results

TOP_DIR = Path(__file__).resolve().parent
# The cocotb runner hands the simulator this process's sys.path as PYTHONPATH.
sys.path[:0] = [str(TOP_DIR), str(TOP_DIR.parent)]
import iv_runner  # noqa: E402

GROUPS = {
    "tmr_campaign": ["test_tmr_campaign", "test_tmr_campaign_dense"],
    "fifo_payload": ["test_fifo_single_bit_upsets", "test_fifo_double_bit_upsets"],
    "tmr_two_copies": ["test_tmr_two_copies_window_limit", "test_tmr_two_copies_fifo_level",
                       "test_tmr_two_copies_round_robin_pointers",
                       "test_tmr_two_copies_slice_counter", "test_tmr_two_copies_credit_count"],
    "data_stores": ["test_cmd_store_upsets_while_running", "test_gs_parity_errors",
                    "test_acc_upsets"],
}
# The cocotb module of each group (default fault_tb).
MODULES = {"data_stores": "store_tb"}
# Groups whose assertion failures are reported and judged here instead of
# ending the simulation.
LOGGED_GROUPS = {"tmr_two_copies"}
ERROR_LIMIT = 100_000

ASSERTION_LINE = re.compile(r"Assertion failed in (\S+)\.(\w+):")

# Every register the two-copy tests flip. Its TMR checker must report the
# upset (it proves the upset reached two copies in one cycle).
FLIPPED = [
    "iron_vector.u_checker.gen_window[2].u_wr_window_tmr",
    "iron_vector.u_checker.gen_window[2].u_lock_tmr",
    "iron_vector.gen_chan[3].u_fifo.u_level_tmr",
    "iron_vector.u_scheduler.u_slice_ptr",
    "iron_vector.u_scheduler.u_start_ptr",
    "iron_vector.u_seq.u_slice_cnt",
    "iron_vector.u_seq.u_credit",
]

# Assertions a two-copy upset is expected to break, and why: (scope pattern,
# assertion name, reason). Nothing else may fire.
FLIPPED_CHECKERS = "^(" + "|".join(re.escape(path) for path in FLIPPED) + r")\.u_iv_tmr_reg_checker$"
EXPECTED_FAILURES = [
    (FLIPPED_CHECKERS, "a_hold_without_enable",
     "two copies flipped in one cycle move the vote without an enable; the "
     "property holds for single upsets only"),
    (FLIPPED_CHECKERS, "a_load_when_enabled",
     "two copies flipped after a load move the vote away from the loaded value"),
    (r"^iron_vector\.u_checker\.u_iv_group_checker_checker$", "a_windows",
     "the checker's copy of the windows follows the bus writes; the upset window "
     "differs from it until software writes the window again"),
    (r"^iron_vector\.u_checker\.u_iv_group_checker_checker$", "a_lock_set_only",
     "the checker's copy of the lock bits follows the bus writes; the upset lock "
     "differs from it until reset"),
    (r"^iron_vector\.gen_chan\[3\]\.u_fifo\.u_iv_cmd_fifo_checker$",
     "a_level_is_pushes_minus_pops",
     "the upset level differs from pushes minus pops until FLUSH sets both"),
    (r"^iron_vector\.u_seq\.u_iv_access_seq_checker$", "a_credit_conservation",
     "the checker counts credits from takes and returns; the upset count differs "
     "from it until reset"),
    (r"^iron_vector\.u_scheduler\.u_iv_scheduler_checker\.gen_twin_rr\[\d\]$",
     "a_twin_slice_round_robin",
     "the upset slice pointer may pass over a waiting channel once, so it waits "
     "more than CHANNELS - 1 other slices for that round"),
    (r"^iron_vector\.u_scheduler\.u_iv_scheduler_checker$", "a_offer_stable",
     "the upset slice pointer moves a waiting offer to another eligible channel; "
     "a_offer_eligible still holds, so the sequencer only takes eligible contexts"),
]


def run_logged(log_path, **kwargs):
    """iv_runner.run with the simulator's output (which it inherits) sent to
    `log_path`; returns the exception of the run, or None."""
    log_path.parent.mkdir(parents=True, exist_ok=True)
    sys.stdout.flush()
    sys.stderr.flush()
    saved = (os.dup(1), os.dup(2))
    error = None
    with open(log_path, "w") as log:
        os.dup2(log.fileno(), 1)
        os.dup2(log.fileno(), 2)
        try:
            iv_runner.run(**kwargs)
        except Exception as exc:  # judged after the log is read
            error = exc
        finally:
            sys.stdout.flush()
            sys.stderr.flush()
            os.dup2(saved[0], 1)
            os.dup2(saved[1], 2)
            os.close(saved[0])
            os.close(saved[1])
    return error


def judge_assertions(text):
    """Problems with the assertion failures reported in a simulator log."""
    fired = {}
    for scope, name in ASSERTION_LINE.findall(text):
        fired[(scope, name)] = fired.get((scope, name), 0) + 1
    problems = []
    for (scope, name), count in sorted(fired.items()):
        if not any(re.search(pattern, scope) and name == allowed
                   for pattern, allowed, _ in EXPECTED_FAILURES):
            problems.append(f"unexpected assertion {scope}.{name} ({count}x)")
    for path in FLIPPED:
        scope = f"{path}.u_iv_tmr_reg_checker"
        if not any(key[0] == scope for key in fired):
            problems.append(f"no TMR checker report for the double upset in {path}")
    summary = ", ".join(f"{scope}.{name} {count}x" for (scope, name), count in sorted(fired.items()))
    return problems, summary


@pytest.mark.parametrize("group", list(GROUPS))
def test_faults(group):
    name = f"top_faults_{group}"
    settings = dict(name=name, toplevel="iron_vector", sources=iv_runner.sim_sources(),
                    test_module=MODULES.get(group, "fault_tb"), seed=1, testcase=GROUPS[group],
                    test_dir=TOP_DIR)
    if group not in LOGGED_GROUPS:
        iv_runner.run(**settings)
        return
    folder = iv_runner.build_dir(name)
    log_path = folder / "fault_sim.log"
    # The cocotb runner names its results file after the pytest test.
    for stale in [*folder.glob("*.result.xml"), folder / "results.xml"]:
        stale.unlink(missing_ok=True)
    error = run_logged(log_path, plusargs=[f"+verilator+error+limit+{ERROR_LIMIT}"], **settings)
    text = log_path.read_text()
    sys.stdout.write(text)
    problems, summary = judge_assertions(text)
    print(f"assertions reported: {summary or 'none'}")
    # The simulator exits non-zero once it has reported an error, so the cocotb
    # results decide; a run without a results file is a failure.
    results = [*folder.glob("*.result.xml"), *folder.glob("results.xml")]
    if len(results) != 1:
        problems.insert(0, f"{len(results)} cocotb results files ({error})")
    else:
        num_tests, num_failed = get_results(results[0])
        if num_tests != len(GROUPS[group]) or num_failed:
            problems.insert(0, f"{num_failed} of {num_tests} cocotb tests failed ({error})")
    assert not problems, "; ".join(problems)
