#!/usr/bin/env python3
"""Run the SymbiYosys proofs in parallel; print one line per property.

A passed unbounded proof (abc pdr, or smtbmc k-induction) passes every
assertion of its wrapper; a failed proof fails the assertions named in the
log and leaves the others UNKNOWN; a timeout, tool error or undecided
induction leaves them all UNKNOWN. Exit status 0 only if every line is PASS.
"""
import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
FORMAL = ROOT / "tests" / "formal"
# Each unit folder holds one or more proofs: an .sby file and the wrapper
# (*_formal.sv, named in its [files]) that holds its assertions.
UNITS = [
    "port_arb",
    "tmr_reg",
    "write_queue",
    "scrubber",
    "frontend",
    "cmd_fifo",
    "group_checker",
    "scheduler",
    "sram_edac_seq",
    "sram_edac_mem_port",
]
LABEL = re.compile(r"^\s*(p_\w+)\s*:\s*assert\b", re.M)
FAILED = re.compile(r"failed assertion \S+?\.(p_\w+)")
STATUS = re.compile(r"DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)")


def proofs_of(unit):
    """(proof name, sby file, wrapper) for every .sby file of a unit."""
    found = []
    for sby_file in sorted((FORMAL / unit).glob("*.sby")):
        wrappers = re.findall(r"^\S+_formal\.sv$", sby_file.read_text(), re.M)
        wrapper = ROOT / wrappers[0] if wrappers else None
        found.append((sby_file.stem, sby_file, wrapper))
    return found


def run_proof(unit, proof, sby_file, wrapper, build, timeout):
    props = LABEL.findall(wrapper.read_text()) if wrapper and wrapper.exists() else []
    if not props:
        return unit, {"proof": "UNKNOWN"}, f"{proof}: no assertions found", 0.0
    if len(re.findall(r"\bassert\b", wrapper.read_text())) != len(props):
        return unit, {p: "UNKNOWN" for p in props}, f"{proof}: an assertion without a p_ label", 0.0
    if not re.search(r"^mode\s+prove\s*$", sby_file.read_text(), re.M):
        return unit, {p: "UNKNOWN" for p in props}, f"{proof}: not an unbounded proof", 0.0
    workdir = build / proof
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    # Own process group, so a timeout also ends the solvers sby started.
    proc = subprocess.Popen(["sby", "-f", "-d", str(workdir), str(sby_file)], cwd=ROOT, env=env,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        log, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return unit, {p: "UNKNOWN" for p in props}, f"{proof}: timeout after {timeout} s", \
            float(timeout)
    elapsed = time.monotonic() - start
    status = STATUS.search(log)
    verdict = status.group(1) if status else "ERROR"
    if verdict == "PASS" and proc.returncode == 0:
        return unit, {p: "PASS" for p in props}, f"{proof}: proved", elapsed
    # A counterexample from the start state fails its assertions; an
    # induction step that does not close leaves them undecided.
    failed = set(FAILED.findall(log)) if verdict == "FAIL" else set()
    results = {p: ("FAIL" if p in failed else "UNKNOWN") for p in props}
    reason = {"FAIL": "counterexample", "UNKNOWN": "undecided"}.get(verdict, verdict.lower())
    return unit, results, f"{proof}: {reason}, see {workdir}/logfile.txt", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=420, help="seconds per proof")
    parser.add_argument("units", nargs="*", default=UNITS)
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = []
    for unit in args.units:
        proofs = proofs_of(unit)
        if not proofs:
            jobs.append((unit, "iv_" + unit, None, None))
        jobs.extend((unit,) + proof for proof in proofs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda job: run_proof(*job, build, args.timeout), jobs))
    all_pass = True
    for unit, results, note, elapsed in outcomes:
        for prop, result in results.items():
            print(f"{unit} {prop} {result}")
            all_pass &= result == "PASS"
        print(f"# {unit}: {note} ({elapsed:.0f} s)")
    print("formal: " + ("all properties proved" if all_pass else "NOT all properties proved"))
    return 0 if all_pass else 1


if __name__ == "__main__":
    sys.exit(main())
