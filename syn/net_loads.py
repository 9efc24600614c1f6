#!/usr/bin/env python3
# Loads on named nets of a flattened Yosys JSON netlist: cell input pins (and output ports) per bit.
import argparse
import fnmatch
import json
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("nets", nargs="+", help="net names, shell patterns allowed")
    args = parser.parse_args()

    with open(args.netlist) as f:
        design = json.load(f)
    tops = [m for m in design["modules"].values() if m["attributes"].get("top")]
    if len(tops) != 1:
        sys.exit("net_loads: expected one top module in " + args.netlist)
    top = tops[0]

    loads = {}  # bit -> input pins
    for cell in top["cells"].values():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) == "input":
                for bit in bits:
                    loads[bit] = loads.get(bit, 0) + 1
    for port in top["ports"].values():
        if port["direction"] == "output":
            for bit in port["bits"]:
                loads[bit] = loads.get(bit, 0) + 1

    status = 0
    for pattern in args.nets:
        names = sorted(n for n in top["netnames"] if fnmatch.fnmatchcase(n, pattern))
        if not names:
            print(f"{pattern}: no such net")
            status = 1
        for name in names:
            bits = top["netnames"][name]["bits"]
            per_bit = [loads.get(b, 0) if isinstance(b, int) else 0 for b in bits]
            print(f"{name}: {sum(per_bit)} loads, per bit (LSB first) {per_bit}")
    return status


if __name__ == "__main__":
    sys.exit(main())
