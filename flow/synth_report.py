"""Read the report that flow/synth_timing.tcl writes after `make synth` and
print slack, the 20 worst register-to-register endpoints, cell and flop
counts per unit, and the TMR copy check. Exits non-zero on a missing section,
an unparsed line, or TMR copies that did not survive.
"""
import re
import sys
from collections import Counter, defaultdict

SLACK_TARGET_NS = 2.7  # 20% of the 13.333 ns period, left for wires


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].split()[0]
            found[name] = [line]
        elif name:
            found[name].append(line)
    for needed in ("cells", "setup", "reg2reg", "ports", "end"):
        if needed not in found:
            sys.exit(f"synth report: section '{needed}' missing")
    return found


def endpoints(lines):
    """Rows of a `report_checks -format end` table: (endpoint, slack)."""
    rows = []
    for line in lines[1:]:
        fields = line.split()
        if not fields or set(line.strip()) <= set("-") or fields[0] in ("Endpoint", "max_delay/setup", "Scene:"):
            continue
        if len(fields) == 4 and re.fullmatch(r"-?\d+\.\d+", fields[3]) and fields[3] != "":
            rows.append((fields[0], float(fields[3])))
        elif line.strip() and not line.startswith(("No paths", "Group", "Scene")):
            sys.exit(f"synth report: unparsed line: {line!r}")
    return rows


def main(path):
    found = sections(open(path).read())
    head = found["cells"][0].split()
    cells, flops = int(head[2]), int(head[4])
    names = [line.split(None, 1)[1] for line in found["cells"][1:] if line.startswith("flop ")]
    if len(names) != flops:
        sys.exit("synth report: flop list does not match the flop count")
    setup = " ".join(found["setup"][1:])
    wns = re.search(r"worst slack max (-?\d+\.\d+)", setup)
    tns = re.search(r"tns max (-?\d+\.\d+)", setup)
    if not wns or not tns:
        sys.exit("synth report: worst slack or tns line missing")
    reg2reg = endpoints(found["reg2reg"])
    ports = endpoints(found["ports"])
    if not reg2reg:
        sys.exit("synth report: no register-to-register paths")
    print(f"worst setup slack (all paths) {float(wns.group(1)):.3f} ns, tns {float(tns.group(1)):.3f} ns")
    print(f"cells {cells}, flops {flops}")
    print("20 worst register-to-register endpoints, slow corner (slack ns):")
    for endpoint, slack in reg2reg:
        print(f"  {slack:8.3f}  {endpoint}")
    worst_port = min((slack for _, slack in ports), default=None)
    print(f"worst path from or to a port: {worst_port}")
    # Flops per unit: the first level of the flattened instance name.
    per_unit = Counter(re.split(r"[./]", name.replace("\\", ""), maxsplit=1)[0] for name in names)
    print("flops per unit:")
    for unit, count in sorted(per_unit.items()):
        print(f"  {count:6d}  {unit}")
    # Every TMR register keeps three copies of equal width.
    copies = defaultdict(Counter)
    for name in names:
        match = re.search(r"^(.*)\.copy_([abc])_q", name.replace("\\", ""))
        if match:
            copies[match.group(1)][match.group(2)] += 1
    bad = [reg for reg, count in copies.items() if len(count) != 3 or len(set(count.values())) != 1]
    print(f"TMR registers found {len(copies)}, with three equal copies {len(copies) - len(bad)}")
    status = 0
    if not copies or bad:
        print("TMR copies lost in: " + ", ".join(sorted(bad)[:20]))
        status = 1
    worst_reg = min(slack for _, slack in reg2reg)
    if worst_reg < SLACK_TARGET_NS:
        print(f"register-to-register slack {worst_reg:.3f} ns is below the {SLACK_TARGET_NS} ns target")
        status = 1
    if worst_port is not None and worst_port < 0:
        print("a port path is negative")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
