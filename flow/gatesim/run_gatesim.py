"""Gate-level checks of a routed netlist in Icarus (`make gatesim`), with the
PDK's standard-cell models and -gno-specify: the reset check from unknown
state, then the block's top-level test through Wishbone (cocotb). Fails on a
missing tool, model or netlist, a build error, or a failed check."""
import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "flow" / "gatesim"
PASS_LINE = "RESET CHECK PASS"
BLOCKS = {
    "sram_edac": {
        "models": [],
        "bench": [ROOT / "tests/sram_edac/sram_async_model.sv", HERE / "sram_edac_gl_bench.sv"],
        "top": "sram_edac_gl_bench",
        "test": "sram_edac_gl_test",
        "python": [ROOT / "tests/sram_edac"],
    },
    "iron_vector": {
        "models": sorted((ROOT / "tests/sram_models").glob("*.sv")),
        "bench": [],
        "top": "iron_vector",
        "test": "iron_vector_gl_test",
        "python": [ROOT / "tests"],
    },
}
# Icarus reads the SRAM models' concurrent assertions as unsupported.
ICARUS_ARGS = ["-g2012", "-gno-specify", "-gsupported-assertions"]


def fail(message):
    sys.exit(f"gatesim: FAIL: {message}")


def cell_models():
    pdk = os.environ.get("PDK_ROOT")
    if not pdk:
        fail("PDK_ROOT is not set")
    folder = Path(pdk) / "ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog"
    return [folder / "sg13g2_stdcell.v", folder / "sg13g2_udp.v"]


def reset_check(block, sources, build):
    vvp = build / f"{block}_reset_check.vvp"
    top = f"{block}_reset_check"
    compile_ = subprocess.run(["iverilog", *ICARUS_ARGS, "-s", top, "-o", str(vvp),
                               *map(str, sources), str(HERE / f"{top}.sv")],
                              capture_output=True, text=True)
    (build / "reset_check_build.log").write_text(compile_.stdout + compile_.stderr)
    if compile_.returncode:
        fail(f"reset check build failed (see {build / 'reset_check_build.log'}):\n"
             + compile_.stderr[-3000:])
    run = subprocess.run(["vvp", "-n", str(vvp)], capture_output=True, text=True, timeout=3600)
    (build / "reset_check.log").write_text(run.stdout + run.stderr)
    print(run.stdout, end="")
    passed = [line for line in run.stdout.splitlines() if line.startswith(PASS_LINE)]
    if run.returncode or len(passed) != 1 or "FAIL" in run.stdout:
        fail(f"reset check of {block}")


def top_test(block, setup, sources, build):
    from cocotb_tools.runner import get_results, get_runner
    # The runner hands the simulator this process's sys.path as PYTHONPATH.
    sys.path[:0] = [str(HERE), *map(str, setup["python"])]
    runner = get_runner("icarus")
    runner.build(sources=[*sources, *setup["bench"]], hdl_toplevel=setup["top"],
                 build_args=ICARUS_ARGS[1:], build_dir=build / "top", timescale=("1ns", "1ps"),
                 always=True)
    results = runner.test(hdl_toplevel=setup["top"], test_module=setup["test"], test_dir=HERE,
                          build_dir=build / "top", results_xml=build / "top" / "results.xml",
                          seed=1, timescale=("1ns", "1ps"))
    tests, failed = get_results(results)
    print(f"gatesim: top-level test of {block}: {tests} run, {failed} failed")
    if tests == 0 or failed:
        fail(f"top-level test of {block}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", required=True, choices=sorted(BLOCKS))
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--build", required=True, type=Path)
    args = parser.parse_args()
    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            fail(f"{tool} not found")
    setup = BLOCKS[args.block]
    sources = [*cell_models(), *setup["models"], args.netlist.resolve()]
    missing = [str(path) for path in [*sources, *setup["bench"]] if not path.exists()]
    if missing:
        fail(f"missing: {', '.join(missing)}")
    args.build.mkdir(parents=True, exist_ok=True)
    reset_check(args.block, sources, args.build)
    top_test(args.block, setup, sources, args.build)
    print(f"gatesim: {args.block} PASS (reset check and top-level test)")


if __name__ == "__main__":
    main()
