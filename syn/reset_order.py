#!/usr/bin/env python3
"""Check the reset order of hii_dsp_top on a flat Yosys JSON netlist, RTL or gates.

The early resets (u_rst_sync.sync_q for the SRAM enable gates, u_rst_sync.port_q for the port
gates) must reach no asynchronous set or reset pin, and every SRAM enable pin must see sync_q.
The late reset (the domain reset) must not reach an SRAM enable pin, and the rst_ni port may
clear only the synchronizer. Exits 1 on a broken rule and 2 when the netlist cannot be checked.
"""

import argparse
import json
import re
import sys
from collections import deque

# Sequential cells of Yosys and of the IHP library, and the SRAM macros; the library's delay
# cells (sg13g2_dlygate*) are combinational
SEQUENTIAL = re.compile(r"^(\$(.*dff.*|.*dlatch.*|sr|ff|mem.*)|sg13g2_(s?df|dl(?!y)|s?lgcp).*"
                        r"|RM_IHPSG13_.*)$")
ASYNC_PINS = {"ARST", "AD", "ALOAD", "SET", "CLR", "RESET_B", "SET_B"}
ENABLE_PINS = {"A_MEN", "A_WEN", "A_REN"}
MACRO = re.compile(r"^RM_IHPSG13_")


def fail_check(message):
    print(f"reset order: cannot check: {message}", file=sys.stderr)
    sys.exit(2)


def load_top(path, top):
    with open(path, encoding="utf-8") as handle:
        modules = json.load(handle)["modules"]
    if top not in modules:
        fail_check(f"module {top} not in {path}")
    module = modules[top]
    for name, cell in module["cells"].items():
        if "port_directions" not in cell:
            fail_check(f"cell {name} of type {cell['type']} has no port directions")
        if cell["type"] in modules and modules[cell["type"]]["cells"]:
            fail_check(f"cell {name} of type {cell['type']} is not flat")
    return module


def build_loads(module):
    loads = {}
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            if cell["port_directions"][port] != "output":
                for bit in bits:
                    loads.setdefault(bit, []).append((name, port))
    return loads


def find_net(module, pattern):
    regex = re.compile(pattern)
    found = [(name, net["bits"]) for name, net in module["netnames"].items()
             if regex.fullmatch(name)]
    if len(found) != 1 or len(found[0][1]) != 1:
        fail_check(f"expected one 1-bit net named {pattern}, found {[name for name, _ in found]}")
    return found[0][1]


def cone(module, loads, start_bits):
    """Endpoints (cell, port) on sequential cells in the combinational fan-out of start_bits."""
    seen = set()
    queue = deque(bit for bit in start_bits if isinstance(bit, int))
    endpoints = set()
    while queue:
        bit = queue.popleft()
        if bit in seen:
            continue
        seen.add(bit)
        for name, port in loads.get(bit, []):
            cell = module["cells"][name]
            if SEQUENTIAL.match(cell["type"]):
                endpoints.add((name, port))
                continue
            for out_port, bits in cell["connections"].items():
                if cell["port_directions"][out_port] == "output":
                    queue.extend(bit for bit in bits if isinstance(bit, int))
    return endpoints


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("--top", default="hii_dsp_top")
    parser.add_argument("--ram", default=r"u_rst_sync\.sync_q")
    parser.add_argument("--ports", default=r"u_rst_sync\.port_q")
    parser.add_argument("--late", default=r"u_rst_sync\.(gen_late\.)?late_q")
    parser.add_argument("--port", default=r"rst_ni")
    parser.add_argument("--own", default="u_rst_sync",
                        help="instance whose flops the rst_ni port may clear")
    args = parser.parse_args()

    module = load_top(args.netlist, args.top)
    loads = build_loads(module)
    cells = module["cells"]

    own = re.compile(rf"(^|[^A-Za-z0-9_]){re.escape(args.own)}[./]")

    def owned(name):
        return own.search(name) is not None

    early = cone(module, loads, find_net(module, args.ram))
    port_gates = cone(module, loads, find_net(module, args.ports))
    late = cone(module, loads, find_net(module, args.late))
    port = cone(module, loads, find_net(module, args.port))

    enables = {(name, port_name) for name, cell in cells.items() if MACRO.match(cell["type"])
               for port_name in cell["connections"] if port_name in ENABLE_PINS}
    if not enables:
        fail_check("no SRAM macro enable pins in the netlist")

    errors = []
    errors += [f"early reset reaches {pin} of {name}" for name, pin in sorted(early | port_gates)
               if pin in ASYNC_PINS and not owned(name)]
    errors += [f"late reset reaches {pin} of {name}" for name, pin in sorted(late)
               if pin in ENABLE_PINS]
    errors += [f"early reset misses {pin} of {name}" for name, pin in sorted(enables - early)]
    errors += [f"rst_ni reaches {pin} of {name}" for name, pin in sorted(port)
               if not owned(name)]
    late_resets = sum(pin in ASYNC_PINS for _, pin in late)
    if late_resets == 0:
        errors.append("late reset reaches no asynchronous reset pin")

    for error in errors:
        print(f"reset order: {error}")
    print(f"reset order: {len(enables)} SRAM enable pins gated by the early reset, "
          f"{late_resets} reset pins on the late reset, {len(errors)} errors")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
