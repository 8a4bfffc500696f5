#!/usr/bin/env python3
"""Report nets that read_slang left undriven.

read_slang drives an undriven net from a constant x through a $buf cell, which
check does not report, so such buffers are listed here as undriven nets.
"""
import json
import sys


def main(path):
    with open(path) as handle:
        design = json.load(handle)
    problems = []
    for module_name, module in design["modules"].items():
        names = {}
        for net_name, net in module.get("netnames", {}).items():
            for bit in net["bits"]:
                names.setdefault(bit, net_name)
        for cell in module.get("cells", {}).values():
            if cell["type"] != "$buf":
                continue
            inputs = cell["connections"]["A"]
            outputs = cell["connections"]["Y"]
            undriven = sorted({names.get(out, str(out)) for bit, out in zip(inputs, outputs) if bit == "x"})
            for net_name in undriven:
                problems.append(f"{module_name}: net {net_name} is undriven")
    for line in problems:
        print(line)
    print(f"{len(problems)} undriven nets")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
