#!/usr/bin/env python3
import re
import sys
from collections import Counter
from pathlib import Path

# Module types that must reach the netlist as their own instances, one per RTL instance.
GADGETS = ("dhk_hpc2_and", "dhk_ref_arith", "dhk_mul_arith", "dhk_keyslot_ref_bool", "dhk_share_gate")
UNMASK = ("dhk_unmask_arith", "dhk_unmask_bool")
SHARE_GATE = "dhk_share_gate"
MACRO = re.compile(r"^fake(ram|regfile)")
IDENT = r"(\\\S+|[A-Za-z_][\w$]*)"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing file {path}")
    return path.read_text()


def base_type(name):
    return name.lstrip("\\").split("$")[0]


# SYNTHESIS STATISTICS
# The design hierarchy section of a build with kept modules, else the top's own section.
def parse_stat(text, design):
    lines = text.splitlines()
    area = None
    for line in lines:
        found = re.match(r"\s*Chip area for top module '\\?(\S+)': ([0-9.]+)$", line)
        if found and found.group(1) == design:
            area = float(found.group(2))
    if area is None:
        for line in lines:
            found = re.match(r"\s*Chip area for module '\\?(\S+)': ([0-9.]+)$", line)
            if found and found.group(1) == design:
                area = float(found.group(2))
    if area is None:
        raise ReportError("synth_stat.txt has no chip area for the top module")

    if "=== design hierarchy ===" in lines:
        start = lines.index("=== design hierarchy ===")
        totals = [i for i in range(start, len(lines)) if "Count including submodules" in lines[i]]
        if len(totals) < 2:
            raise ReportError("synth_stat.txt design hierarchy section has no totals block")
        first = totals[1]
    else:
        header = f"=== {design} ==="
        if header not in lines:
            raise ReportError(f"synth_stat.txt has no section {header}")
        first = lines.index(header)
        first = next((i for i in range(first, len(lines)) if "Local Count" in lines[i]), None)
        if first is None:
            raise ReportError(f"synth_stat.txt section {header} has no count block")

    cells = None
    types = Counter()
    for line in lines[first + 3:]:
        if not line.strip():
            if cells is not None:
                break
            continue
        if re.match(r"\s*(\d+|-)\s+-\s+(wires|wire bits|public wires|public wire bits|ports|port bits"
                    r"|submodules|memories|memory bits|processes)$", line):
            if "submodules" in line:
                break
            continue
        found = re.match(r"\s*(\d+)\s+(\S+)\s+cells$", line)
        if found:
            cells = int(found.group(1))
            continue
        found = re.match(r"\s*(\d+)\s+(\S+)\s+(\S+)$", line)
        if found and cells is not None:
            types[found.group(3)] += int(found.group(1))
            continue
        raise ReportError(f"synth_stat.txt: unparsed line: {line.strip()}")
    if cells is None:
        raise ReportError("synth_stat.txt has no cell count for the top module")
    return cells, area, types


# NETLIST AND ELABORATION
# Instances of each module type below the top, each module counted as often as it is placed.
def instance_counts(modules, design):
    if design not in modules:
        raise ReportError(f"top module {design} not found")
    memo = {}

    def below(module):
        if module not in memo:
            total = Counter()
            for child in modules[module]:
                total[child] += 1
                if child in modules:
                    total.update(below(child))
            memo[module] = total
        return memo[module]

    return below(design)


def parse_rtlil(text):
    modules = {}
    kept = set()
    attributes = []
    current = None
    for line in text.splitlines():
        if line.startswith("attribute ") and current is None:
            attributes.append(line)
        elif line.startswith("module "):
            current = line.split()[1].lstrip("\\")
            modules[current] = []
            if any(attribute.startswith("attribute \\keep_hierarchy ") and not attribute.endswith(" 0")
                   for attribute in attributes):
                kept.add(current)
            attributes = []
        elif line == "end" and current is not None:
            current = None
        elif line.startswith("  cell ") and current is not None:
            modules[current].append(line.split()[1].lstrip("\\"))
    return modules, kept


def parse_netlist(text):
    modules = {}
    current = None
    instance = re.compile(rf"^  {IDENT}\s+{IDENT}\s*\($")
    for line in text.splitlines():
        found = re.match(rf"^module {IDENT}\s*\(", line)
        if found:
            current = found.group(1).lstrip("\\")
            modules[current] = []
        elif line.startswith("endmodule"):
            current = None
        elif current is not None:
            found = instance.match(line)
            if found:
                modules[current].append(found.group(1).lstrip("\\"))
    return modules


def check_gadgets(rtl, kept, netlist, design):
    rtl_counts = instance_counts(rtl, design)
    net_counts = instance_counts(netlist, design)
    failures = []

    def by_type(counts, wanted):
        total = Counter()
        for name, count in counts.items():
            if base_type(name) in wanted:
                total[base_type(name)] += count
        return total

    rtl_types = by_type(rtl_counts, GADGETS + UNMASK)
    net_types = by_type(net_counts, GADGETS + UNMASK)
    rows = []
    for gadget in GADGETS:
        rows.append((gadget, rtl_types[gadget], net_types[gadget]))
        if rtl_types[gadget] != net_types[gadget]:
            failures.append(f"{gadget}: {rtl_types[gadget]} in the RTL, {net_types[gadget]} in the netlist")
        unkept = sorted(m for m in rtl if base_type(m) == gadget and m not in kept and rtl_counts[m])
        if unkept:
            failures.append(f"{gadget} without keep_hierarchy: {unkept[0]}")

    # The unmask modules are flattened. Each must keep the share gates it contains.
    for unmask in UNMASK:
        placed = [m for m in rtl if base_type(m) == unmask and rtl_counts[m]]
        gates = [gate for m in placed for gate in rtl[m] if base_type(gate) == SHARE_GATE]
        missing = [gate for gate in gates if net_counts[gate] == 0]
        rows.append((f"{unmask} share gates", len(gates), len(gates) - len(missing)))
        if missing:
            failures.append(f"{unmask}: share gate {missing[0]} missing from the netlist")
        if len(gates) != 3 * len(placed):
            failures.append(f"{unmask}: {len(placed)} instances hold {len(gates)} share gates, not three each")

    missing = sorted(m for m in rtl_counts if m in kept and net_counts[m] != rtl_counts[m])
    if missing:
        failures.append(f"kept module {missing[0]} placed {rtl_counts[missing[0]]} times in the RTL, "
                        f"{net_counts[missing[0]]} in the netlist")
    return rows, failures


# TIMING SUMMARY
def parse_timing(text):
    corners = {}
    paths = []
    units = []
    endpoints = None
    registers = None
    unconstrained = []
    reset_fanout = None
    reset = {}
    for line in text.splitlines():
        fields = line.split()
        try:
            if fields[0] == "corner" and len(fields) == 8 and fields[2::2] == ["setup_wns", "setup_tns", "hold_wns"]:
                corners[fields[1]] = (float(fields[3]), float(fields[5]), float(fields[7]))
            elif fields[0] == "path" and len(fields) == 7:
                paths.append((fields[1], float(fields[2]), fields[3], fields[4], fields[5], fields[6]))
            elif fields[0] == "unit" and len(fields) == 8:
                units.append((fields[1], fields[2], float(fields[3]), int(fields[4]), int(fields[5]),
                              fields[6], fields[7]))
            elif fields[0] == "endpoints" and len(fields) == 3:
                endpoints = int(fields[2])
            elif fields[0] == "registers" and len(fields) == 3:
                registers = (int(fields[1]), int(fields[2]))
            elif fields[0] == "unconstrained" and len(fields) == 2:
                unconstrained.append(fields[1])
            elif fields[0] == "reset_fanout" and len(fields) == 3:
                reset_fanout = (int(fields[1]), int(fields[2]))
            elif fields[0] == "reset" and len(fields) == 8 and fields[2] in ("max", "min"):
                gates, ports, other = int(fields[4]), int(fields[5]), int(fields[6])
                worst = None if fields[3] == "none" else float(fields[3])
                if (worst is None) != (gates + ports + other == 0):
                    raise ValueError
                reset[fields[1], fields[2]] = (worst, gates, ports, other, fields[7])
            else:
                raise ValueError
        except (IndexError, ValueError):
            raise ReportError(f"dhk_synth_timing.rpt: unparsed line: {line}") from None
    for corner in ("WC", "BC"):
        if corner not in corners:
            raise ReportError(f"dhk_synth_timing.rpt has no summary for corner {corner}")
    if not paths or not units or endpoints is None or registers is None:
        raise ReportError("dhk_synth_timing.rpt has no path, unit, endpoint or register section")
    if sum(unit[3] for unit in units) != endpoints:
        raise ReportError("dhk_synth_timing.rpt: unit endpoints do not add up to the total")
    if reset_fanout is None:
        raise ReportError("dhk_synth_timing.rpt has no reset fanout")
    for corner in ("WC", "BC"):
        for check in ("max", "min"):
            if (corner, check) not in reset:
                raise ReportError(f"dhk_synth_timing.rpt has no reset {check} paths at corner {corner}")
    return corners, paths, units, registers, unconstrained, (reset_fanout, reset)


def slack_text(slack):
    return "none" if slack is None else f"{slack:.1f} ps"


def main():
    if len(sys.argv) != 4:
        print("usage: synth_report.py DESIGN RESULTS_DIR REPORTS_DIR", file=sys.stderr)
        return 2
    design = sys.argv[1]
    results = Path(sys.argv[2])
    reports = Path(sys.argv[3])

    try:
        cells, area, types = parse_stat(read(reports / "synth_stat.txt"), design)
        problems = re.findall(r"^Found and reported (\d+) problems\.$", read(reports / "synth_check.txt"), re.M)
        if len(problems) != 1:
            raise ReportError("synth_check.txt has no problem count")
        netlist = parse_netlist(read(results / "1_2_yosys.v"))
        rtl, kept = parse_rtlil(read(results / "1_1_yosys_canonicalize.rtlil"))
        corners, paths, units, registers, unconstrained, reset = parse_timing(read(reports / "dhk_synth_timing.rpt"))
        rows, failures = check_gadgets(rtl, kept, netlist, design)
    except ReportError as error:
        print(f"SYNTH REPORT FAIL: {error}")
        return 1

    if int(problems[0]) > 0:
        failures.append(f"the Yosys check of the netlist found {problems[0]} problems")
    placed = instance_counts(netlist, design)
    leaf_cells = sum(count for name, count in placed.items() if name not in netlist)
    macros = sum(count for name, count in placed.items() if MACRO.match(name))
    if leaf_cells != cells:
        failures.append(f"netlist holds {leaf_cells} cells, synth_stat.txt {cells}")
    if macros != sum(count for name, count in types.items() if MACRO.match(name)):
        failures.append("macro count of the netlist and of synth_stat.txt differ")

    setup_wns, setup_tns, _ = corners["WC"]
    hold_wns = corners["BC"][2]
    print(f"{design}")
    print(f"  cells              {cells}")
    print(f"  area               {area:.1f} um2")
    print(f"  macros             {macros}")
    print(f"  setup WNS, WC      {setup_wns:.1f} ps (TNS {setup_tns:.1f} ps)")
    print(f"  hold WNS, BC       {hold_wns:.1f} ps")
    (fanout_gates, fanout_ports), reset_paths = reset
    print(f"  reset setup, WC    {slack_text(reset_paths['WC', 'max'][0])}")
    print(f"  reset hold, BC     {slack_text(reset_paths['BC', 'min'][0])}")
    print(f"  reset endpoints    {fanout_gates} clock-gate test pins, {fanout_ports} ports")

    print("worst setup paths at WC (slack ps, start unit -> end unit, startpoint -> endpoint)")
    for corner, slack, start_unit, end_unit, start, end in paths:
        print(f"  {slack:9.1f}  {start_unit} -> {end_unit}  {start} -> {end}")

    units.sort(key=lambda row: row[2])
    print("setup by endpoint unit at WC (worst slack ps, endpoints, failing)")
    for corner, unit, worst, count, failing, start, end in units:
        print(f"  {unit:24s} {worst:9.1f} {count:8d} {failing:8d}")

    print("worst setup path of the ten worst units at WC (slack ps, startpoint -> endpoint)")
    for corner, unit, worst, count, failing, start, end in units[:10]:
        print(f"  {unit:18s} {worst:9.1f}  {start} -> {end}")

    print(f"registers, clocked  {registers[0]}, {registers[1]}")
    print(f"unconstrained endpoints  {' '.join(unconstrained) if unconstrained else 'none'}")
    if registers[0] != registers[1]:
        failures.append(f"{registers[0] - registers[1]} registers have no clock")

    # RESET PATHS
    # Every clock-gate test enable and output port that i_rst_n reaches must be timed. Hold
    # is judged here too, because in dhk_top these paths lie in glue that no layout covers.
    print("reset paths (worst slack, clock-gate test pins, ports, other endpoints, worst endpoint)")
    for corner, check in (("WC", "max"), ("WC", "min"), ("BC", "max"), ("BC", "min")):
        worst, gates, ports, other, end = reset_paths[corner, check]
        label = "setup" if check == "max" else "hold"
        print(f"  {corner} {label:5s} {slack_text(worst):>10s} {gates:6d} {ports:6d} {other:6d}  {end}")
        if (gates, ports) != (fanout_gates, fanout_ports):
            failures.append(f"i_rst_n reaches {fanout_gates} clock-gate test pins and {fanout_ports} ports, "
                            f"{gates} and {ports} are timed for {label} at {corner}")
        if worst is not None and worst < 0:
            failures.append(f"negative reset {label} slack at {corner}, {worst:.1f} ps to {end}")

    print("gadget instances (RTL elaboration, netlist)")
    for name, rtl_count, net_count in rows:
        print(f"  {name:34s} {rtl_count:6d} {net_count:6d}")

    if setup_wns < 0:
        failures.append(f"negative setup slack at WC, {setup_wns:.1f} ps")
    for failure in failures:
        print(f"SYNTH REPORT FAIL: {failure}")
    if failures:
        return 1
    # Hold before placement is read with ideal clocks and no hold buffers, so it is reported
    # here and judged by make pnr.
    print("SYNTH REPORT PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
