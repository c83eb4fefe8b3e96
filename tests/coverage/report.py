"""Merge the coverage data files of `make coverage` and judge them.

Merges every run's data file with verilator_coverage, then prints, per block,
the line and branch figures of each of its synthesizable RTL files and the
block's totals, and the hit count of every cover point of the verification
plan's cover-point table. Each block's totals are a gate of their own. Fails
on a figure under its target, an unhit cover point, a missing data file, or
anything it cannot read.

A coverage point is counted once per source position (file, line, column,
type, kind): its hits are summed over instances, builds and runs.

Usage: report.py DATA_DIR OUT_DIR [--block NAME ...] (default: every block).
"""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path, PurePath

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0
# Blocks: name, synthesis file list, and the pattern of the list's files that
# are the block's own. A file in two lists (iv_tmr_reg, iv_reset_sync) counts
# once, in the first block that names it (the engine), with its hits from
# every run of both blocks' tests.
BLOCKS = [
    ("iron_vector", "rtl/iron_vector.f", "*"),
    ("sram_edac", "rtl/sram_edac.f", "rtl/sram_edac*.sv"),
]
# The verification plan's cover-point table is the engine's.
COVER_POINT_BLOCK = "iron_vector"
# Synthesizable files left out of the figures, each with its reason (also in
# the verification plan's exclusion table).
EXCLUDED_FILES = {
    "rtl/iv_pkg.sv": "types and constants; its one function builds the Hsiao "
                     "table at elaboration (a constant), never at run time",
    "rtl/sram_edac_pkg.sv": "types and constants; its one function builds the Hsiao "
                            "column table at elaboration (a constant), never at run time",
}
# Files in which Verilator places no line or branch point at all (continuous
# assignments and instances only); a file listed here that gains points, or any other file
# without points, fails the report.
NO_POINT_FILES = {
    "rtl/iv_sram_wrap.sv": "structure only: the macro instances are chosen at elaboration",
    "rtl/iv_simd_mul.sv": "continuous assignments only",
    "rtl/sram_edac.sv": "structure only: parameter checks, the units' instances, one "
                        "continuous assignment",
}
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")
TABLE_ROW = re.compile(r"^(c_[\w*]+)\s{2,}(\S.*)$")
BINS = re.compile(r"^(\d+) bins")


def fail(message):
    print(f"coverage: FAIL: {message}")
    sys.exit(1)


def block_files():
    """Each block's counted files in list order, and its excluded files."""
    counted = set()
    blocks = {}
    for name, file_list, own in BLOCKS:
        files, excluded = [], []
        for line in (ROOT / file_list).read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line or not PurePath(line).match(own) or line in counted:
                continue
            (excluded if line in EXCLUDED_FILES else files).append(line)
            counted.add(line)
        if not files:
            fail(f"{name}: no files in {file_list}")
        blocks[name] = (files, excluded)
    return blocks


def plan_cover_points():
    """Names in the verification plan's cover-point table (the table whose
    first column is headed "cover point")."""
    names = []
    borders = None
    for line in (ROOT / "doc" / "verification.rst").read_text().splitlines():
        if borders is None:
            if line.startswith("cover point "):
                borders = 1
            continue
        if line.startswith("==="):
            borders += 1
            if borders == 3:
                break
            continue
        match = TABLE_ROW.match(line)
        if match:
            bins = BINS.match(match.group(2))
            names.append((match.group(1), int(bins.group(1)) if bins else 1))
    if not names:
        fail("no cover-point table in the verification plan")
    return names


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="strict").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = POINT.match(line)
        if not match:
            fail(f"{path.name}:{number}: unparsed line")
        fields = dict(FIELD.findall("\x01" + match.group(1).lstrip("\x01")))
        points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path.name}: no coverage points")
    return points


def repo_path(path):
    """A source path of the data, relative to the tree it was built from."""
    return "rtl/" + path.rsplit("/rtl/", 1)[1] if "/rtl/" in path else path


def summary_of(annotate_out):
    """Line and branch figures from verilator_coverage's own summary."""
    found = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", annotate_out, re.M)
        if not match:
            fail(f"no {kind} figure in verilator_coverage's summary")
        found[kind] = (int(match.group(1)), int(match.group(2)))
    return found


def judge_block(name, files, excluded, code, lines, out_dir, problems):
    """Print the block's per-file figures and totals; add its problems."""
    block_dir = out_dir / name
    block_dir.mkdir(parents=True, exist_ok=True)
    keys = sorted(key for key in code if key[0] in files)
    if not keys:
        print(f"block {name}: no coverage points in any run")
        problems.append(f"{name}: no coverage points in any run (its tests did not run)")
        return
    # The same points with the instance folded, for verilator_coverage's own
    # summary: a cross-check of the figures computed here.
    folded = block_dir / "rtl_folded.dat"
    folded.write_text("# SystemC::Coverage-3\n" + "".join(
        f"C '{lines[key]}' {code[key]}\n" for key in keys))
    annotate = subprocess.run(["verilator_coverage", "--annotate", str(block_dir / "annotated"),
                               "--annotate-all", str(folded)],
                              capture_output=True, text=True, check=True)
    tool = summary_of(annotate.stdout)

    totals = {"line": [0, 0], "branch": [0, 0]}
    print(f"block {name}:")
    print(f"{'file':32} {'line':>16} {'branch':>16}")
    for file_name in files:
        cells = []
        for kind in ("line", "branch"):
            hits = [code[key] for key in keys if key[0] == file_name and key[3] == kind]
            covered, total = sum(1 for h in hits if h), len(hits)
            totals[kind][0] += covered
            totals[kind][1] += total
            cells.append(f"{covered:5}/{total:5} " + (f"{100.0 * covered / total:5.1f}%" if total else "  n/a "))
        has_points = any(key[0] == file_name for key in keys)
        if not has_points and file_name not in NO_POINT_FILES:
            problems.append(f"{file_name}: no coverage points in any run")
        if has_points and file_name in NO_POINT_FILES:
            problems.append(f"{file_name}: has coverage points but is listed as having none")
        print(f"{file_name:32} {cells[0]:>16} {cells[1]:>16}")
    for kind in ("line", "branch"):
        covered, total = totals[kind]
        percent = 100.0 * covered / total if total else 0.0
        print(f"{name} total {kind}: {covered}/{total} = {percent:.2f}% (target {TARGET:.0f}%)")
        if tuple(totals[kind]) != tool[kind]:
            problems.append(f"{name} {kind}: {covered}/{total} here, {tool[kind]} by "
                            "verilator_coverage")
        if percent < TARGET:
            problems.append(f"{name} {kind} coverage {percent:.2f}% is under {TARGET:.0f}%")
    for file_name in excluded:
        print(f"excluded file {file_name}: {EXCLUDED_FILES[file_name]}")


def main(data_dir, out_dir, chosen):
    data_dir, out_dir = Path(data_dir), Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    expected = sorted(data_dir.glob("*.expect"))
    if not expected:
        fail(f"no runs recorded in {data_dir}")
    missing = [p.with_suffix(".dat").name for p in expected if not p.with_suffix(".dat").exists()]
    if missing:
        fail(f"missing data files: {', '.join(missing)}")
    merged = out_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged),
                    *[str(p.with_suffix(".dat")) for p in expected]], check=True)

    blocks = block_files()
    counted = {file_name for files, _ in blocks.values() for file_name in files}
    code = defaultdict(int)   # (file, line, column, type, kind) -> hits
    user = defaultdict(int)   # cover point name -> hits
    lines = {}
    for fields, count in read_points(merged):
        kind = fields.get("t")
        if kind == "user":
            user[fields.get("o", "?")] += count
        elif kind in ("line", "branch") and repo_path(fields.get("f", "")) in counted:
            key = (repo_path(fields["f"]), int(fields["l"]), int(fields.get("n", 0)), kind,
                   fields.get("o", ""))
            code[key] += count
            lines[key] = "\x01" + "\x01".join(
                f"{k}\x02{fields[k]}" for k in ("f", "l", "n", "t", "o") if k in fields)

    problems = []
    for name in chosen:
        judge_block(name, *blocks[name], code, lines, out_dir, problems)

    if COVER_POINT_BLOCK in chosen:
        print("cover points of the verification plan:")
        for name, bins in plan_cover_points():
            pattern = re.compile(re.escape(name).replace(r"\*", r"\w+") + "$")
            matched = {k: v for k, v in user.items() if pattern.match(k)}
            if len(matched) != bins:
                problems.append(f"cover point {name}: {len(matched)} points built, {bins} planned")
            if not matched:
                print(f"  {name:40} not built")
            for point, hits in sorted(matched.items()):
                print(f"  {point:40} {hits}")
                if hits == 0:
                    problems.append(f"cover point {point}: unhit")
    else:
        print(f"cover points of the verification plan ({COVER_POINT_BLOCK}): not judged, "
              f"block {COVER_POINT_BLOCK} not chosen")
    (out_dir / "user_points.txt").write_text(
        "".join(f"{k} {v}\n" for k, v in sorted(user.items())))
    if problems:
        for problem in problems:
            print(f"coverage: FAIL: {problem}")
        sys.exit(1)
    print(f"coverage: PASS ({', '.join(chosen)})")


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("data_dir")
    parser.add_argument("out_dir")
    parser.add_argument("--block", nargs="+", choices=[name for name, _, _ in BLOCKS],
                        default=[name for name, _, _ in BLOCKS], help="judge only these blocks")
    arguments = parser.parse_args()
    main(arguments.data_dir, arguments.out_dir, arguments.block)
