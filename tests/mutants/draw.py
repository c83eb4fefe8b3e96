"""Draw the lines for the mutation table once: `shuf` with a recorded seed over
the statement lines of the engine's synthesizable units, half from lines that
look like control logic and half from the rest. Prints file:line and text."""
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# Control logic: branches, compares, boolean conditions, and the names of
# enables, handshakes, states, pointers and counters. A non-blocking
# assignment's "<=" is not a compare.
CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=|[^<]<\s*[A-Za-z0-9_(']|[^=<>-]>=?\s*[A-Za-z0-9_(']|&&|\|\||"
                     r"_en\b|_en\s*=|valid|grant|state|ptr|level|count|full|empty|ready")
STATEMENT = re.compile(r"\bassign\b|<=|=|\bif\s*\(|\?")
SKIP = re.compile(r"^\s*(//|\*|/\*|`|localparam|parameter|typedef|import|module|endmodule|"
                  r"input|output|logic|wire|genvar|function|endfunction|return|\.|\)|end\b|begin\b|"
                  r"for\s*\(|always|initial|\$error|else\s*$|if\s*\(!rst_ni\)|[A-Z][A-Z0-9_]*\s*=\s*[^=;]*,\s*$)")


def candidates(file_list="rtl/iron_vector.f"):
    lines = []
    for entry in (ROOT / file_list).read_text().splitlines():
        entry = entry.split("//")[0].strip()
        if not entry or entry.endswith("_pkg.sv"):
            continue
        for number, text in enumerate((ROOT / entry).read_text().splitlines(), start=1):
            code = text.split("//")[0]
            # A line that only opens a multi-line assignment pattern has no
            # fault of its own that compiles; an elaboration-time parameter
            # check makes no hardware.
            if (code.strip() and STATEMENT.search(code) and not SKIP.match(code)
                    and not code.rstrip().endswith("'{") and ": gen_bad" not in code):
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


def main(seed, count=30):
    lines = candidates()
    control = [line for line in lines if CONTROL.search(line[2])]
    other = [line for line in lines if not CONTROL.search(line[2])]
    print(f"# seed {seed}: {len(control)} control and {len(other)} other candidate lines")
    for pool, name in ((control, "control"), (other, "other")):
        for row in shuffled(pool, seed, count // 2):
            print(f"{name}\t{row}")


if __name__ == "__main__":
    main(int(sys.argv[1]) if len(sys.argv) > 1 else 1)
