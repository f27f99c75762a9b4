#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CELL_LINE = re.compile(r"unit (\S+) cells (\d+) area ([\d.]+)$")
TOTAL_LINE = re.compile(r"total cells (\d+) macros (\d+)$")
SLACK_LINE = re.compile(r"worst_slack (-?[\d.]+)$")
TNS_LINE = re.compile(r"tns (-?[\d.]+)$")
THROUGH_LINE = re.compile(r"through (?:none|([\d.]+) from (\S+) to (\S+))$")
UNIT_NAME = re.compile(r"(top|u_\w+)$")
PORT_LINE = re.compile(r"(input|output) (\w+) (?:slack (-?[\d.]+)|unconstrained)$")
PATH_LINE = re.compile(r"path (\S+)->(\S+) slack (-?[\d.]+) endpoints (\d+) from (\S+) to (\S+)$")

TOPS = ("pv_vpu_a", "pv_vpu_e")


def read_sections(path, expected):
    if not path.is_file():
        sys.exit(f"FAIL synth: report {path} is missing")
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("== "):
            current = line[3:].strip()
            sections[current] = []
        elif current is None:
            sys.exit(f"FAIL synth: {path}:{number} lies outside any section")
        else:
            sections[current].append((number, line))
    for name in expected:
        if name not in sections:
            sys.exit(f"FAIL synth: {path} has no {name} section")
    return sections


def parse(path, lines, patterns):
    results = []
    for number, line in lines:
        for pattern in patterns:
            match = pattern.match(line)
            if match:
                results.append((pattern, match))
                break
        else:
            sys.exit(f"FAIL synth: {path}:{number} is not understood: {line}")
    return results


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: read_reports.py SYNTH_DIR [DESIGN]")
    design = sys.argv[2] if len(sys.argv) == 3 else "pv_vpu_a"
    reports = Path(sys.argv[1]) / "reports" / "asap7" / design / "base"

    cells_path = reports / "pv_cells.rpt"
    slack_path = reports / "pv_slack.rpt"
    cells = read_sections(cells_path, ["CELLS"])
    slack = read_sections(slack_path, ["SLACK", "PORTS", "PATHS"])

    units = []
    total = None
    for pattern, match in parse(cells_path, cells["CELLS"], [CELL_LINE, TOTAL_LINE]):
        if pattern is CELL_LINE:
            units.append((match[1], int(match[2]), float(match[3])))
        else:
            total = (int(match[1]), int(match[2]))
    if not units or total is None:
        sys.exit(f"FAIL synth: {cells_path} has no cell counts")
    # Cells are counted by the first name in their hierarchical path, so in
    # the full design a name the flow escaped or an instance outside the units
    # shows up here.
    for name, _, _ in units:
        if design in TOPS and not UNIT_NAME.match(name):
            sys.exit(f"FAIL synth: {cells_path} counts cells under '{name}', which is not a unit")
    if sum(count for _, count, _ in units) != total[0]:
        sys.exit(f"FAIL synth: the unit counts in {cells_path} do not add up to the total")

    worst = None
    tns = None
    through = None
    for pattern, match in parse(slack_path, slack["SLACK"], [SLACK_LINE, TNS_LINE, THROUGH_LINE]):
        if pattern is SLACK_LINE:
            worst = float(match[1])
        elif pattern is TNS_LINE:
            tns = float(match[1])
        else:
            through = match
    if worst is None or tns is None or through is None:
        sys.exit(f"FAIL synth: {slack_path} lacks the worst slack, the total negative slack "
                 "or the port-to-port path")

    ports = [match for _, match in parse(slack_path, slack["PORTS"], [PORT_LINE])]
    if design not in TOPS and not ports:
        sys.exit(f"FAIL synth: {slack_path} has no port budgets")
    paths = [match for _, match in parse(slack_path, slack["PATHS"], [PATH_LINE])]

    end_slack = {}
    for match in paths:
        end_slack[match[2]] = min(end_slack.get(match[2], 0.0), float(match[3]))

    print(f"{'unit':<24} {'cells':>9} {'area um2':>10} {'worst slack ps':>15}")
    for name, count, area in units:
        slack_text = f"{end_slack[name]:.1f}" if name in end_slack else "met"
        print(f"{name:<24} {count:>9} {area:>10.1f} {slack_text:>15}")
    print(f"{'total':<24} {total[0]:>9}   ({total[1]} macros)")
    print()
    print(f"worst setup slack at the slow corner: {worst:.1f} ps, total negative slack {tns:.1f} ps")
    if through[1] is None:
        print("no timed path from an input port to an output port")
    else:
        print(f"longest port-to-port path: {float(through[1]):.1f} ps, {through[2]} -> {through[3]}")
    if ports:
        # Slack of the worst path from an input bus or to an output bus, which
        # is the time that logic of another unit may add on that side.
        print()
        print(f"{'port':<28} {'side':<7} {'slack ps':>9}")
        for match in ports:
            slack_text = "none" if match[3] is None else f"{float(match[3]):.1f}"
            print(f"{match[2]:<28} {match[1]:<7} {slack_text:>9}")
    if paths:
        print()
        print(f"{'from':<12} {'to':<12} {'slack ps':>9} {'endpoints':>10}  worst path")
        for match in sorted(paths, key=lambda m: float(m[3])):
            print(f"{match[1]:<12} {match[2]:<12} {float(match[3]):>9.1f} {match[4]:>10}  "
                  f"{match[5]} -> {match[6]}")

    if worst < 0:
        print(f"FAIL synth: negative setup slack ({worst:.1f} ps) at 2500 ps")
        return 1
    print("PASS synth")
    return 0


if __name__ == "__main__":
    sys.exit(main())
