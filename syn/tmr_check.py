"""Checks the synthesized netlist of the top for lost triplicated copies.

The first argument is the flow's flat netlist, read into Yosys without cell
definitions and written as JSON. The copy arrays of sey_tmr_reg (copy_q) are
kept wires, so they survive in the netlist even when their flops are merged.
Every copy bit must still have a flop of its own, named after it, and every
register must have three copies of each bit. The second argument is the
elaborated design before synthesis, flattened, which gives the number of
registers and copy bits that the netlist must have.
"""

import json
import re
import sys
from collections import defaultdict

COPIES = 3
NET = re.compile(r"^(.*)\.(copy_q(?:\[\d+\])*)$")
FLOP = re.compile(r"^(.*)\.(copy_q(?:\[\d+\])*)\$")


def main():
    module = json.load(open(sys.argv[1]))["modules"]["sey_roc_top"]

    expected = defaultdict(set)
    for net, info in module["netnames"].items():
        match = NET.match(net)
        if match:
            instance, name = match.groups()
            if len(info["bits"]) == 1:
                expected[instance].add(name)
            else:
                offset = info.get("offset", 0)
                expected[instance].update(f"{name}[{offset + index}]" for index in range(len(info["bits"])))

    flops = defaultdict(set)
    for cell, info in module["cells"].items():
        match = FLOP.match(cell)
        if match and info["type"].startswith("sg13g2_") and "Q" in info["connections"]:
            flops[match.group(1)].add(match.group(2))

    problems = []
    for instance, names in sorted(expected.items()):
        missing = names - flops[instance]
        if missing or len(names) % COPIES:
            problems.append(f"{instance}: {len(names)} copy bits, {len(missing)} without a flop of their own")

    elaborated = json.load(open(sys.argv[2]))["modules"]["sey_roc_top"]["netnames"]
    widths = [len(info["bits"]) for net, info in elaborated.items() if net.endswith(".copy_q")]
    total = sum(len(names) for names in expected.values())
    if (len(widths), sum(widths)) != (len(expected), total):
        problems.append(f"{len(widths)} registers with {sum(widths)} copy bits before synthesis, "
                        f"{len(expected)} with {total} after")

    for problem in problems[:50]:
        print(f"synth: triplication lost: {problem}")
    print(f"synth: {len(expected)} triplicated registers, {total} copy bits, "
          f"{sum(len(names) for names in flops.values())} copy flops, {len(problems)} with lost copies")
    sys.exit(1 if problems or not expected else 0)


main()
