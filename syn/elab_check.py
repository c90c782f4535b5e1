"""Checks the netlists that syn/elab.tcl writes into the elaboration folder.

nets.json holds the named nets of the elaborated design without cells. The
slang frontend ties every undriven bit to x, so an x bit is an undriven bit.

tmr.json holds the design after the merging passes of synthesis, reduced to
the flops that drive sey_tmr_reg copy arrays (copy_q, three copies of Width
bits). Every bit of every copy must still come from a flop of its own.
"""

import json
import re
import sys
from pathlib import Path

SHOWN = 50


def top_module(path):
    netlist = json.loads(path.read_text())
    tops = [
        (name, module)
        for name, module in netlist["modules"].items()
        if int(module.get("attributes", {}).get("top", "0"), 2) == 1
    ]
    if len(tops) != 1:
        raise SystemExit(f"elab: expected one top module in {path}, found {len(tops)}")
    return tops[0]


def undriven_nets(module):
    problems = []
    for net, info in module["netnames"].items():
        if net.startswith("$"):
            continue
        undriven = [index for index, bit in enumerate(info["bits"]) if bit == "x"]
        if undriven:
            offset = info.get("offset", 0)
            shown = ",".join(str(index + offset) for index in undriven[:8])
            more = ",..." if len(undriven) > 8 else ""
            problems.append(f"{net}[{shown}{more}]")
    return problems


def lost_copies(module):
    drivers = {}
    for cell in module["cells"].values():
        for bit in cell["connections"].get("Q", []):
            drivers[bit] = drivers.get(bit, 0) + 1

    registers = 0
    bits = 0
    problems = []
    for net, info in module["netnames"].items():
        if not re.search(r"(^|\.)copy_q$", net):
            continue
        copy_bits = info["bits"]
        registers += 1
        bits += len(copy_bits) // 3
        if len(copy_bits) % 3 != 0:
            problems.append(f"{net}: {len(copy_bits)} bits are not three copies")
            continue
        own = {bit for bit in copy_bits if isinstance(bit, int) and drivers.get(bit) == 1}
        if len(own) != len(copy_bits):
            problems.append(f"{net}: {len(own)} flop bits of their own for "
                            f"{len(copy_bits) // 3} x 3")
    return registers, bits, problems


def main():
    folder = Path(sys.argv[1])
    top, module = top_module(folder / "nets.json")
    undriven = undriven_nets(module)
    _, module = top_module(folder / "tmr.json")
    registers, bits, lost = lost_copies(module)

    for problem in undriven[:SHOWN]:
        print(f"elab: undriven bits: {problem}")
    for problem in lost[:SHOWN]:
        print(f"elab: triplication lost: {problem}")
    print(f"elab: {top}: {len(undriven)} nets with undriven bits")
    print(f"elab: {top}: {registers} triplicated registers, {bits} bits, "
          f"{len(lost)} without three copies")

    failed = bool(undriven or lost)
    if registers == 0:
        print("elab: no sey_tmr_reg copies found, so triplication is unchecked")
        failed = True
    print("elab: failed" if failed else "elab: clean")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
