"""Draw the lines for a mutation table once: `shuf` with a recorded seed over
the statement lines of a block's synthesizable units, half from lines that
look like control logic and half from the rest. Prints file:line and text.
Usage: draw.py SEED [--list FILE_LIST] [--own GLOB]; the defaults are the
engine's list and all its files but the package."""
import argparse
import hashlib
import re
import subprocess
import tempfile
from pathlib import Path, PurePath

ROOT = Path(__file__).resolve().parents[2]
ENGINE_LIST = "rtl/iron_vector.f"
# Control logic: branches, compares, boolean conditions, and the names of
# enables, handshakes, states, pointers and counters. A non-blocking
# assignment's "<=" is not a compare.
CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=|[^<]<\s*[A-Za-z0-9_(']|[^=<>-]>=?\s*[A-Za-z0-9_(']|&&|\|\||"
                     r"_en\b|_en\s*=|valid|grant|state|ptr|level|count|full|empty|ready")
STATEMENT = re.compile(r"\bassign\b|<=|=|\bif\s*\(|\?")
SKIP = re.compile(r"^\s*(//|\*|/\*|`|localparam|parameter|typedef|import|module|endmodule|"
                  r"input|output|logic|wire|genvar|function|endfunction|return|\.|\)|end\b|begin\b|"
                  r"for\s*\(|always|initial|\$error|else\s*$|if\s*\(!rst_ni\)|[A-Z][A-Z0-9_]*\s*=\s*[^=;]*,\s*$)")


def elaboration_check(code, file_list):
    """An elaboration-time parameter check (a generate block holding only
    $error) makes no hardware. The engine names its blocks gen_bad_*; its
    recorded draw skipped that name only (iv_scrubber's g_bad_interval stayed
    in its pool, undrawn), and keeps doing so to reproduce. Other lists also
    skip g_bad_*."""
    return ": gen_bad" in code or (file_list != ENGINE_LIST and ": g_bad" in code)


def candidates(file_list=ENGINE_LIST, own="*"):
    lines = []
    for entry in (ROOT / file_list).read_text().splitlines():
        entry = entry.split("//")[0].strip()
        if not entry or entry.endswith("_pkg.sv") or not PurePath(entry).match(own):
            continue
        for number, text in enumerate((ROOT / entry).read_text().splitlines(), start=1):
            code = text.split("//")[0]
            # A line that only opens a multi-line assignment pattern has no
            # fault of its own that compiles.
            if (code.strip() and STATEMENT.search(code) and not SKIP.match(code)
                    and not code.rstrip().endswith("'{") and not elaboration_check(code, file_list)):
                lines.append((entry, number, code.strip()))
    return lines


def shuffled(items, seed, count):
    """`shuf -n count` over the items, its random source a stream derived from the seed."""
    with tempfile.NamedTemporaryFile() as source:
        block = hashlib.sha256(str(seed).encode()).digest()
        for _ in range(1 << 14):
            source.write(block)
            block = hashlib.sha256(block).digest()
        source.flush()
        text = "\n".join(f"{path}:{number}:{code}" for path, number, code in items) + "\n"
        run = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                             input=text, capture_output=True, text=True, check=True)
    return run.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("seed", type=int, nargs="?", default=1)
    parser.add_argument("--list", default=ENGINE_LIST, help="synthesis file list, from the root")
    parser.add_argument("--own", default="*", help="draw only from the list's files matching this")
    parser.add_argument("--count", type=int, default=30)
    args = parser.parse_args()
    lines = candidates(args.list, args.own)
    control = [line for line in lines if CONTROL.search(line[2])]
    other = [line for line in lines if not CONTROL.search(line[2])]
    print(f"# seed {args.seed}: {len(control)} control and {len(other)} other candidate lines")
    for pool, name in ((control, "control"), (other, "other")):
        for row in shuffled(pool, args.seed, args.count // 2):
            print(f"{name}\t{row}")


if __name__ == "__main__":
    main()
