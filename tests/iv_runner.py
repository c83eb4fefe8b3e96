"""Build and run one cocotb testbench on Verilator, in build/<name>/.

Every test runs with assertions on, random initial flop values from a fixed
seed, and a cocotb seed fixed by the caller, so a run repeats exactly.

With IV_COVERAGE_DIR set (``make coverage``), every build adds Verilator's
line and user coverage, runs with the same toplevel, sources, parameters and
options share one build (the coverage build's compile is the slow part), and
every run writes its coverage data file into that folder; without it nothing
changes.
"""
import fcntl
import hashlib
import json
import os
import sys
import zlib
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[1]
TESTS = ROOT / "tests"


def file_list(name):
    """Paths named in a file list of rtl/ (one per line, relative to the root)."""
    paths = []
    for line in (ROOT / "rtl" / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            paths.append(ROOT / line)
    return paths


def sim_sources():
    """The whole design for simulation: RTL, bound checkers, SRAM models."""
    return file_list("iron_vector_sim.f")


def checkers(*units):
    """Bound checkers of `units` (e.g. "iv_pool"), after the reset-seen guard
    they share; a checker that is missing fails the build list."""
    paths = [ROOT / "rtl" / "sva" / "iv_sva_arm.sv"]
    paths += [ROOT / "rtl" / "sva" / f"{unit}_checker.sv" for unit in units]
    missing = [str(path) for path in paths if not path.exists()]
    assert not missing, f"missing checker source(s): {missing}"
    return paths


def build_dir(name):
    """Build folder of run `name`; IV_BUILD_ROOT lets parallel runs of the same
    test use separate folders."""
    return Path(os.environ.get("IV_BUILD_ROOT", ROOT / "build")) / name


COVERAGE_ENV = "IV_COVERAGE_DIR"
COVERAGE_BUILD_ARGS = ("--coverage-line", "--coverage-user")


def coverage_dir():
    """Folder of the coverage data files, or None when coverage is off."""
    value = os.environ.get(COVERAGE_ENV)
    return Path(value) if value else None


def coverage_file(name, testcase):
    """Data file of one run: named after the run and its test cases, so runs of
    one build with different cases keep their own files. A marker written
    before the run lets the merge step find a data file that never came."""
    folder = coverage_dir()
    folder.mkdir(parents=True, exist_ok=True)
    cases = [testcase] if isinstance(testcase, str) else list(testcase or [])
    stem = name
    if cases:
        stem += "." + "-".join(cases)
    if len(stem) > 120:
        stem = f"{name}.{zlib.crc32(stem.encode()):08x}"
    index = 0
    while (folder / f"{stem}.{index}.expect").exists():
        index += 1
    marker = folder / f"{stem}.{index}.expect"
    marker.write_text(f"{name}\n")
    return folder / f"{stem}.{index}.dat"


def shared_build_dir(toplevel, sources, parameters, build_args):
    """Build folder shared by every coverage run of one configuration."""
    key = json.dumps([toplevel, [str(s) for s in sources], sorted((str(k), str(v)) for k, v in
                      parameters.items()), list(build_args)])
    return build_dir(f"shared_{toplevel}_{hashlib.sha1(key.encode()).hexdigest()[:12]}")


def run(name, toplevel, sources, test_module, parameters=None, seed=1,
        build_args=(), plusargs=(), testcase=None, test_dir=None):
    """Build `toplevel` from `sources` and run the cocotb module `test_module`.

    `test_module` is importable from `test_dir` (default: tests/unit).
    Raises (through the cocotb runner) when any cocotb test fails.
    """
    folder = build_dir(name)
    sim_folder = folder
    cover_path = None
    if coverage_dir() is not None:
        cover_path = coverage_file(name, testcase)
        # Later options win: the shared build compiles on every core, since
        # the runs that wait for it cannot use them meanwhile.
        build_args = [*COVERAGE_BUILD_ARGS, *build_args, "--build-jobs", str(os.cpu_count() or 2)]
        plusargs = [*plusargs, f"+verilator+coverage+file+{cover_path}"]
        sim_folder = shared_build_dir(toplevel, sources, parameters or {}, build_args)
    module_dir = Path(test_dir) if test_dir else TESTS / "unit"
    runner = get_runner("verilator")
    if cover_path is None:
        build(runner, folder, toplevel, sources, parameters, build_args)
    else:
        # One build at a time in a shared folder (parallel workers share it).
        sim_folder.mkdir(parents=True, exist_ok=True)
        with open(sim_folder.with_name(sim_folder.name + ".lock"), "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            build(runner, sim_folder, toplevel, sources, parameters, build_args)
    # cocotb's runner hands the caller's sys.path to the simulator's Python.
    for path in (str(TESTS), str(module_dir)):
        if path not in sys.path:
            sys.path.insert(0, path)
    env_path = os.pathsep.join([str(module_dir), str(TESTS), os.environ.get("PYTHONPATH", "")])
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        build_dir=str(sim_folder),
        test_dir=str(folder),
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        extra_env={"PYTHONPATH": env_path},
    )
    # A run that executed no test, or lost its results, is a failure.
    num_tests, num_failed = get_results(results)
    if num_tests == 0 or num_failed:
        raise AssertionError(f"{name}: {num_failed} of {num_tests} cocotb tests failed")
    if cover_path is not None and not cover_path.exists():
        raise AssertionError(f"{name}: no coverage data file written")


def build(runner, folder, toplevel, sources, parameters, build_args):
    """Verilate and compile `toplevel` in `folder`."""
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_dir=str(folder),
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Werror-USERERROR",
            "-Wno-lint",
            "-Wno-style",
            "-O2",
            # Unroll the encoder and decoder loops fully: Verilator otherwise
            # evaluates them as loops, about 40 times slower.
            "--unroll-count", "300",
            "--unroll-stmts", "100000",
            "--build-jobs", "2",
            *build_args,
        ],
    )


if __name__ == "__main__":
    sys.exit("import this module from a pytest file")
