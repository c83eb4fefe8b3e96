"""Elaborate the design in Yosys (read_slang) and fail on any finding.

Findings: an inferred latch, a combinational loop, an undriven or a multiply
driven net. Every Yosys warning must fall in one of these classes; any other
warning, a missing CHECK summary or a failed run is a failure too.
"""
import re
import subprocess
import sys
from pathlib import Path

CLASSES = [
    ("combinational loop", re.compile(r"logic loop", re.I)),
    ("undriven net", re.compile(r"no driver|undriven|is used but has no driver", re.I)),
    ("multiply driven net", re.compile(r"multiple conflicting drivers|multiple drivers|driven by more than one", re.I)),
    ("latch", re.compile(r"latch", re.I)),
]


def main(file_list, build_dir, top="iron_vector"):
    root = Path(__file__).resolve().parents[1]
    build = Path(build_dir)
    build.mkdir(parents=True, exist_ok=True)
    blackboxes = " ".join(str(p) for p in sorted((root / "flow" / "blackbox").glob("*.v")))
    script = (
        f"read_slang {blackboxes} -f {root / file_list} --top {top}\n"
        f"hierarchy -check -top {top}\n"
        "proc\n"
        "flatten\n"
        "opt_clean\n"
        "check\n"
        "select -count t:$dlatch t:$adlatch t:$dlatchsr t:$sr\n"
    )
    (build / "elab.ys").write_text(script)
    log = build / "yosys.log"
    run = subprocess.run(["yosys", "-s", str(build / "elab.ys"), "-l", str(log)],
                         cwd=root, capture_output=True, text=True,
                         env={"TMPDIR": "/tmp", "PATH": __import__("os").environ["PATH"]})
    findings = []
    if run.returncode != 0:
        findings.append(f"yosys exited {run.returncode}: {run.stderr.strip()[-400:]}")
    text = log.read_text() if log.exists() else ""
    for line in text.splitlines():
        if not line.startswith("Warning:"):
            continue
        kind = next((name for name, pattern in CLASSES if pattern.search(line)), "unparsed warning")
        findings.append(f"{kind}: {line}")
    if "Found and reported 0 problems." not in text:
        findings.append("CHECK pass summary missing or reports problems")
    latch_counts = re.findall(r"^(\d+) objects\.", text, re.M)
    if len(latch_counts) != 1:
        findings.append("latch count line missing")
    elif int(latch_counts[0]) != 0:
        findings.append(f"latch: {latch_counts[0]} latch cells inferred")
    findings += tmr_copies_kept(root, build)
    for finding in findings:
        print(finding)
    print(f"elab: {len(findings)} findings")
    return 1 if findings else 0


def tmr_copies_kept(root, build, width=8):
    """Synthesise one TMR register: all three copies must survive as flops."""
    log = build / "tmr_synth.log"
    script = (f"read_slang {root / 'rtl/iv_tmr_reg.sv'} -G WIDTH={width} --top iv_tmr_reg; "
              "synth -top iv_tmr_reg; select -count t:$_DFF*")
    run = subprocess.run(["yosys", "-p", script, "-l", str(log)], cwd=root,
                         capture_output=True, text=True,
                         env={"TMPDIR": "/tmp", "PATH": __import__("os").environ["PATH"]})
    counts = re.findall(r"^(\d+) objects\.", log.read_text() if log.exists() else "", re.M)
    if run.returncode != 0 or len(counts) != 1:
        return ["TMR synthesis check did not run"]
    if int(counts[0]) != 3 * width:
        return [f"TMR copies merged: {counts[0]} flops for a {width}-bit register, expected {3 * width}"]
    print(f"TMR check: {counts[0]} flops for a {width}-bit triplicated register")
    return []


if __name__ == "__main__":
    # Usage: elab_check.py FILE_LIST BUILD_DIR [--top MODULE] (default iron_vector)
    args = sys.argv[1:]
    top = "iron_vector"
    if "--top" in args:
        index = args.index("--top")
        top = args[index + 1]
        del args[index:index + 2]
    sys.exit(main(args[0], args[1], top))
