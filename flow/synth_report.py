"""Read the report that flow/synth_timing.tcl writes in `make synth` and print
what the timing repair changed, the slow-corner setup slack (worst and total
negative), the 20 worst register-to-register endpoints, port paths, cell and
flop counts per unit, and the TMR copy check. Exits non-zero on a missing
section, an unparsed line, lost TMR copies, a missed slack target, or more
cells or flops than the specification's area targets.
"""
import re
import sys
from collections import Counter, defaultdict

SLACK_TARGET_NS = 2.7  # 20% of the 13.333 ns period, left for wires
CELL_TARGET = 90000  # after the fanout and timing repair
FLOP_TARGET = 17000
SECTIONS = ("repair", "cells", "below_target", "reg2reg", "ports", "end")
ROW = re.compile(r"^(\S+) \(\S+\)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)( \(VIOLATED\)| \(MET\))?$")
NOISE = re.compile(r"^(max_delay/setup group \S+|Endpoint\s+Delay\s+Delay\s+Slack|Required\s+Actual|-+|No paths found\.|)$")


def read_sections(path):
    found = {"flops": []}
    name = None
    for line in open(path).read().splitlines():
        if line.startswith("flop ") and name in (None, "repair"):
            found["flops"].append(line[5:])
        elif line.startswith("== "):
            name = line[3:].split()[0]
            found[name] = [line]
        elif name:
            found[name].append(line)
        else:
            sys.exit(f"synth report: unparsed line: {line!r}")
    missing = [name for name in SECTIONS if name not in found]
    if missing:
        sys.exit(f"synth report: section(s) {', '.join(missing)} missing")
    return found


def endpoints(lines):
    """(endpoint, slack) rows of `report_checks -format end` tables."""
    rows = []
    for line in lines[1:]:
        match = ROW.match(line.strip())
        if match:
            rows.append((match.group(1), float(match.group(4))))
        elif not NOISE.match(line.strip()):
            sys.exit(f"synth report: unparsed line: {line!r}")
    return rows


def main(path):
    found = read_sections(path)
    repair = found["repair"][0].split()
    if len(repair) != 6 or not (repair[3].isdigit() and repair[5].isdigit()):
        sys.exit(f"synth report: unparsed line: {found['repair'][0]!r}")
    head = found["cells"][0].split()
    cells, flops = int(head[2]), int(head[4])
    names = found["flops"]
    if len(names) != flops:
        sys.exit(f"synth report: {len(names)} flops listed, {flops} counted")
    below = endpoints(found["below_target"])
    violations = [(endpoint, slack) for endpoint, slack in below if slack < 0]
    reg2reg = endpoints(found["reg2reg"])
    ports = endpoints(found["ports"])
    if not reg2reg or not ports:
        sys.exit("synth report: no register-to-register or port paths")
    worst = min([slack for _, slack in reg2reg + ports + violations])
    tns = sum(slack for _, slack in violations)
    print(f"slow corner, clk_i paths: worst setup slack {worst:.3f} ns, "
          f"total negative slack {tns:.3f} ns over {len(violations)} endpoints")
    print(f"timing repair: {repair[3]} instances added (buffers), {repair[5]} resized")
    print(f"cells {cells} (target {CELL_TARGET}), flops {flops} (target {FLOP_TARGET})")
    below_units = Counter(re.split(r"[.]", name.replace("\\", ""), maxsplit=1)[0]
                          for name, _ in below)
    print(f"endpoints under the {SLACK_TARGET_NS} ns target: {len(below)}, by unit: " +
          ", ".join(f"{unit} {count}" for unit, count in sorted(below_units.items())))
    print("20 worst register-to-register endpoints (slack ns):")
    for endpoint, slack in reg2reg:
        print(f"  {slack:8.3f}  {endpoint}")
    print("worst port paths (slack ns):")
    for endpoint, slack in ports:
        print(f"  {slack:8.3f}  {endpoint}")
    # Flops per unit: the first level of the flattened instance name.
    per_unit = Counter(re.split(r"[.]", name.replace("\\", ""), maxsplit=1)[0] for name in names)
    print("flops per unit:")
    for unit, count in sorted(per_unit.items()):
        print(f"  {count:6d}  {unit}")
    # Every TMR register keeps three copies of equal width.
    copies = defaultdict(Counter)
    for name in names:
        match = re.search(r"^(.*)\.copy_([abc])_q", name.replace("\\", ""))
        if match:
            copies[match.group(1)][match.group(2)] += 1
    bad = sorted(reg for reg, count in copies.items()
                 if len(count) != 3 or len(set(count.values())) != 1)
    print(f"TMR registers {len(copies)}, with three equal copies {len(copies) - len(bad)}")
    status = 0
    if not copies or bad:
        print("TMR copies lost in: " + ", ".join(bad[:20]))
        status = 1
    worst_reg = min(slack for _, slack in reg2reg)
    if worst_reg < SLACK_TARGET_NS:
        print(f"MISSED: register-to-register slack {worst_reg:.3f} ns < {SLACK_TARGET_NS} ns")
        status = 1
    if cells > CELL_TARGET:
        print(f"MISSED: {cells} cells > {CELL_TARGET}")
        status = 1
    if flops > FLOP_TARGET:
        print(f"MISSED: {flops} flops > {FLOP_TARGET}")
        status = 1
    if min(slack for _, slack in ports) < 0:
        print("MISSED: a port path has negative slack")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
