#!/usr/bin/env python3
# ============================================================================
# undriven.py : report nets that the slang frontend tied to x
# ============================================================================

import json
import sys

# read_slang drives a never-assigned variable, or the unassigned bits of one,
# from an all-x buffer, so Yosys check sees a driver. Such buffers are the
# undriven nets.


def main(path):
    design = json.load(open(path))
    problems = []
    for module_name, module in design["modules"].items():
        names = {}
        for net_name, net in module.get("netnames", {}).items():
            for index, bit in enumerate(net["bits"]):
                if isinstance(bit, int) and not net.get("hide_name"):
                    names.setdefault(bit, f"{net_name}[{index}]")
        for cell in module.get("cells", {}).values():
            if cell["type"] not in ("$buf", "$pos"):
                continue
            source = cell["connections"]["A"]
            target = cell["connections"]["Y"]
            for driver, bit in zip(source, target):
                if driver == "x":
                    problems.append(f"{module_name}: {names.get(bit, bit)} is undriven")
    for problem in problems:
        print(problem)
    if problems:
        print(f"{len(problems)} undriven bits")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
