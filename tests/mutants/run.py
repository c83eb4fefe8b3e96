"""Run the mutation tables: plant each row's one-line fault in a copy of the
tree, run the row's test there, and classify the outcome. A kill is an
assertion, a model mismatch or the testbench's cycle watchdog (a failed cocotb
test); a build error, a crash or a wall-clock time-out is no kill. Each table
allows at most two waived rows.
Usage: run.py [--table TSV ...] [--jobs N] [--only ID ...] [--update] [--work DIR]
(default: every table below; --only needs one table)."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLES = [HERE / "mutants.tsv", HERE / "sram_edac.tsv"]
FIELDS = ["id", "file", "line", "control", "old", "new", "test", "result", "waiver"]
TIME_LIMIT = 1200
MAX_WAIVERS = 2


def read_table(table):
    rows = [line for line in table.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(table, rows):
    header = [line for line in table.read_text().splitlines() if line.startswith("#")]
    with table.open("w") as out:
        out.write("\n".join(header) + "\n")
        out.write("\t".join(FIELDS) + "\n")
        for row in rows:
            out.write("\t".join(row[field] for field in FIELDS) + "\n")


def plant(row, copy):
    """Copy the rtl/ and tests/ files git knows (tracked, or new and not
    ignored) and apply the fault to the copy."""
    shutil.rmtree(copy, ignore_errors=True)
    known = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard",
                            "rtl", "tests"], cwd=ROOT, check=True, capture_output=True,
                           text=True).stdout.split()
    for name in known:
        if not (ROOT / name).is_file():
            continue
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        return None, f"old text no longer at {row['file']}:{row['line']}"
    if row["old"] not in lines[index]:
        return None, "old text not found"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return copy, ""


def run_row(row, copy):
    copy, problem = plant(row, copy)
    if copy is None:
        return "error: " + problem
    env = dict(os.environ, IV_BUILD_ROOT=str(copy / "build"), TMPDIR="/tmp")
    try:
        run = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                              row["test"]], cwd=copy, env=env, capture_output=True, text=True,
                             timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return "no kill: wall-clock time-out"
    output = run.stdout + run.stderr
    (copy / "pytest.log").write_text(output)
    if run.returncode == 0:
        return "survived"
    # A kill needs a simulation that ran and reported a failed cocotb test,
    # or one that a failed assertion stopped ($stop before cocotb's summary);
    # anything else means the build failed or the simulator crashed.
    failed = re.search(r"\bTESTS=\d+ PASS=\d+ FAIL=([1-9]\d*)", output)
    stopped = re.search(r"Assertion failed in .*\n.*Verilog \$stop", output)
    if not failed and "cocotb tests failed" not in output and not stopped:
        return "no kill: build error or crash"
    if "Assertion failed" in output:
        return "killed: assertion"
    return "killed: test failure (model mismatch or watchdog)"


def report(table, chosen, results):
    """Print one table's rows and summary; return its number of failures."""
    failures = 0
    waived = 0
    for row, result in zip(chosen, results):
        row["result"] = result
        ok = result.startswith("killed")
        if not ok and row["waiver"] not in ("", "-"):
            waived += 1
            ok = result == "survived"
        failures += 0 if ok else 1
        print(f"{table.name} m{row['id']:>2} {row['file']}:{row['line']:<5} {result}"
              + (f" (waived: {row['waiver']})" if row["waiver"] not in ("", "-") else ""))
    killed = sum(result.startswith("killed") for result in results)
    print(f"mutants {table.name}: {killed} killed, {waived} waived, {failures} not killed, "
          f"of {len(chosen)}")
    if waived > MAX_WAIVERS:
        print(f"mutants {table.name}: more than {MAX_WAIVERS} waivers")
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", nargs="+", type=Path, default=TABLES)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--update", action="store_true", help="write the results into the table")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants",
                        help="folder of the planted copies")
    args = parser.parse_args()
    if args.only and len(args.table) != 1:
        parser.error("--only needs exactly one --table")
    jobs = []
    tables = []
    for table in args.table:
        rows = read_table(table)
        chosen = [row for row in rows if not args.only or row["id"] in args.only]
        if not chosen:
            print(f"mutants {table.name}: empty table")
            return 1
        tables.append((table, rows, chosen))
        jobs += [(row, args.work.resolve() / table.stem / f"m{row['id']}") for row in chosen]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run_row(*job), jobs))
    failures = 0
    for table, rows, chosen in tables:
        failures += report(table, chosen, results[:len(chosen)])
        results = results[len(chosen):]
        if args.update:
            write_table(table, rows)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
