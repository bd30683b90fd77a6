#!/usr/bin/env python3
import json
import sys
from collections import defaultdict, deque


def read_names(path):
    with open(path) as handle:
        return [line.strip() for line in handle if line.strip()]


USAGE = "usage: netlist_cones.py NETLIST.json TOP STOP_CELLS SOURCES_0 SOURCES_1 SOURCES_2"


def main():
    # The name lists hold one cell or wire name a line. The last line printed is the number
    # of share pairs whose cones meet outside the stop cells.
    if len(sys.argv) != 7:
        sys.exit(USAGE)
    netlist, top, stop_path = sys.argv[1:4]
    source_paths = sys.argv[4:7]

    with open(netlist) as handle:
        design = json.load(handle)
    if top not in design["modules"]:
        sys.exit(f"module {top} not in {netlist}")
    module = design["modules"][top]

    # CONNECTIVITY
    sinks = defaultdict(list)  # net bit to the cells that read it
    drives = defaultdict(list)  # cell to the net bits it drives
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            direction = directions.get(port)
            if direction is None:
                sys.exit(f"port {port} of cell {name} ({cell['type']}) has no direction")
            for bit in bits:
                if not isinstance(bit, int):
                    continue
                if direction in ("input", "inout"):
                    sinks[bit].append(name)
                if direction in ("output", "inout"):
                    drives[name].append(bit)

    bit_name = {}
    for name, net in module["netnames"].items():
        for bit in net["bits"]:
            if isinstance(bit, int) and (bit not in bit_name or net.get("hide_name", 0) == 0):
                bit_name.setdefault(bit, name)

    stop = set(read_names(stop_path))
    missing = [name for name in stop if name not in module["cells"]]
    if missing:
        sys.exit(f"stop cells not in {top}: {missing[:4]}")

    # CONES
    # A stop cell joins the cone but is not expanded, as in the select rule of Yosys.
    cones = []
    for path in source_paths:
        start = set()
        for name in read_names(path):
            if name not in module["netnames"]:
                sys.exit(f"source wire {name} not in {top}")
            start.update(bit for bit in module["netnames"][name]["bits"] if isinstance(bit, int))
        bits = set(start)
        cells = set()
        queue = deque(start)
        while queue:
            bit = queue.popleft()
            for cell in sinks[bit]:
                if cell in cells:
                    continue
                cells.add(cell)
                if cell in stop:
                    continue
                for out in drives[cell]:
                    if out not in bits:
                        bits.add(out)
                        queue.append(out)
        cones.append((bits, cells))
        print(f"share {len(cones) - 1}: {len(start)} source bits, {len(cells)} cells in the cone")

    errors = 0
    for first, second in ((0, 1), (0, 2), (1, 2)):
        cells = sorted((cones[first][1] & cones[second][1]) - stop)
        nets = sorted(bit_name.get(bit, str(bit)) for bit in cones[first][0] & cones[second][0])
        if cells or nets:
            print(f"shares {first} and {second} meet at {(cells + nets)[:6]}")
            errors += 1
    print(f"errors {errors}")


if __name__ == "__main__":
    main()
