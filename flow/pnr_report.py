"""Sign-off summary of one `make pnr` run, read from the stock flow's final
reports and the per-corner report of flow/pnr_timing.tcl: routed and unrouted
nets, router DRC violations, instances off the power grid, setup and hold WNS
and TNS at each corner, cell count, area and utilisation, the worst ten paths
per corner.

Usage: pnr_report.py <work folder> <design>. Exits non-zero on a missing
report or section, an unparsed line, an unrouted net, a DRC violation, an
instance off the power grid, or a negative setup or hold slack at any corner.
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
WORST = 10
NUMBER = r"(-?\d+(?:\.\d+)?(?:e[-+]?\d+)?)"
END_ROW = re.compile(rf"^(\S+) \(\S+\)\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}( \(VIOLATED\))?$")
SUMMARY_ROW = re.compile(rf"^(\S+) \((\S+)\)\s+(\S+) \((\S+)\)\s+{NUMBER}$")
NOISE = re.compile(r"^(Startpoint\s+Endpoint\s+Slack|Endpoint\s+Required\s+Actual\s+Slack|"
                   r"Endpoint\s+Delay\s+Delay\s+Slack|"
                   r"\S+ group \S+|Required\s+Actual|-+|No paths found\.|)$")
ROUTING = re.compile(r"^nets routed (\d+) unrouted (\d+)$")


def fail(message):
    sys.exit(f"pnr report: FAIL: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def sections(text, path):
    found, name = {}, None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:]
            found[name] = []
        elif name is None:
            fail(f"{path}: text before the first section: {line!r}")
        else:
            found[name].append(line)
    wanted = ["routing", "end"] + [f"{corner} {check} {part}" for corner in CORNERS
                                   for check in CHECKS for part in ("violators", "worst", "reset")]
    missing = [name for name in wanted if name not in found]
    if missing:
        fail(f"{path}: section(s) missing: {', '.join(missing)}")
    return found


def rows(lines, pattern, where):
    parsed = []
    for line in lines:
        match = pattern.match(line.strip())
        if match:
            parsed.append(match.groups())
        elif not NOISE.match(line.strip()):
            fail(f"{where}: unparsed line: {line!r}")
    return parsed


def metric(metrics, key):
    if key not in metrics:
        fail(f"metric {key} missing from the final metrics")
    return metrics[key]


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py <work folder> <design>")
    work, design = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs/ihp-sg13g2" / design / "base"
    reports = work / "reports/ihp-sg13g2" / design / "base"
    problems = []

    timing_path = work / "pnr_timing.rpt"
    found = sections(read(timing_path), timing_path)
    routing = [ROUTING.match(line) for line in found["routing"] if line.strip()]
    if not routing or routing[0] is None:
        fail(f"{timing_path}: routing line missing or unparsed")
    routed, unrouted = map(int, routing[0].groups())
    names = [line for line in found["routing"][1:] if line.strip()]
    if any(not line.startswith("unrouted ") for line in names) or len(names) != unrouted:
        fail(f"{timing_path}: unparsed routing section")
    print(f"nets: {routed} routed, {unrouted} unrouted")
    if unrouted or routed == 0:
        problems.append(f"{unrouted} unrouted nets: {', '.join(n[9:] for n in names[:5])}")

    # Router DRC: the violation list the detailed router writes, and its log.
    drc = read(reports / "5_route_drc.rpt").count("violation type:")
    logged = re.findall(r"Number of violations = (\d+)", read(logs / "5_2_route.log"))
    if not logged:
        fail("5_2_route.log: no violation count")
    if int(logged[-1]) != drc:
        fail(f"5_route_drc.rpt lists {drc} violations, the router's log {logged[-1]}")
    print(f"router DRC violations: {drc}")
    if drc:
        problems.append(f"{drc} router DRC violations")

    # The flow's own final counts: timing violations (all corners) must be
    # none; slew, capacitance and fanout limits are printed for the record.
    finish = read(reports / "6_finish.rpt")
    counts = {}
    for what in ("setup", "hold", "max slew", "max cap", "max fanout"):
        match = re.search(rf"^{what} violation count (\d+)$", finish, re.M)
        if not match:
            fail(f"6_finish.rpt: no {what} violation count")
        counts[what] = int(match.group(1))
    print("flow final counts: " + ", ".join(f"{what} {n}" for what, n in counts.items()))
    if counts["setup"] or counts["hold"]:
        problems.append(f"the flow counts {counts['setup']} setup and {counts['hold']} hold "
                        "violations")

    # The final IR analysis names every instance or shape off the grid
    # (a macro's supply pins included).
    off_grid = re.findall(r"Unconnected (?:instance|node|shape) .*", read(logs / "6_report.log"))
    print(f"power grid: {len(off_grid)} unconnected instances or shapes")
    if off_grid:
        problems.append(f"power grid: {off_grid[0]} ({len(off_grid)} in all)")

    metrics = json.loads(read(logs / "6_report.json"))
    worst = {}
    for corner in CORNERS:
        for check in CHECKS:
            where = f"{timing_path} {corner} {check}"
            violators = rows(found[f"{corner} {check} violators"], END_ROW, where)
            tns = sum(min(float(row[3]), 0.0) for row in violators)
            paths = sorted(rows(found[f"{corner} {check} worst"], SUMMARY_ROW, where),
                           key=lambda row: float(row[4]))[:WORST]
            if not paths:
                fail(f"{where}: no paths reported")
            reset = rows(found[f"{corner} {check} reset"], SUMMARY_ROW, where)
            if not reset:
                fail(f"{where}: no reset {'recovery' if check == 'setup' else 'removal'} "
                     "check: the synchronized reset is not timed")
            wns = float(paths[0][4])
            worst[check] = min(worst.get(check, wns), wns)
            print(f"{corner:4} {check:5}  WNS {wns:7.3f} ns  TNS {tns:8.3f} ns  "
                  f"({len(violators)} violating endpoints; reset "
                  f"{'recovery' if check == 'setup' else 'removal'} {float(reset[0][4]):.3f} ns)")
            for start, _, end, _, slack in paths:
                print(f"    {float(slack):7.3f}  {start} -> {end}")
            if wns < 0 or violators:
                problems.append(f"{corner} {check} WNS {wns:.3f} ns, TNS {tns:.3f} ns")
    # The per-corner figures must agree with the flow's own worst slacks.
    for check in CHECKS:
        flow = float(metric(metrics, f"finish__timing__{check}__ws"))
        if abs(flow - worst[check]) > 0.0015:
            fail(f"{check} WNS {worst[check]:.3f} ns over the corners, the flow's {flow:.4f} ns")

    cells = metric(metrics, "finish__design__instance__count__stdcell")
    area = metric(metrics, "finish__design__instance__area__stdcell")
    util = metric(metrics, "finish__design__instance__utilization")
    macros = metric(metrics, "finish__design__instance__count__macros")
    print(f"cells: {cells} standard cells ({macros} macros), {area:.0f} um2, "
          f"utilisation {100 * util:.1f}%")

    if problems:
        fail("; ".join(problems))
    print("pnr report: PASS")


if __name__ == "__main__":
    main()
