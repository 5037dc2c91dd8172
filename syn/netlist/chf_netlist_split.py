#!/usr/bin/env python3
# ============================================================================
# chf_netlist_split.py : chf_top netlist split into its top-level blocks
# ============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TOP = "chf_top"
MODULE = re.compile(r"^module\s+(\\\S+|\w+)")
INSTANCE = re.compile(r"^\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s+\($")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    modules = {}
    lines = None
    with open(path) as netlist:
        for line in netlist:
            found = MODULE.match(line)
            if found:
                lines = []
                modules[plain(found.group(1))] = lines
            if lines is not None:
                lines.append(line)
            if line.startswith("endmodule"):
                lines = None
    return modules


def children(lines, modules):
    found = []
    for line in lines:
        match = INSTANCE.match(line)
        if match and plain(match.group(1)) in modules:
            found.append((plain(match.group(1)), plain(match.group(2))))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    args = parser.parse_args()

    modules = read_modules(args.netlist)
    if TOP not in modules:
        sys.exit(f"netlist_split: no module {TOP} in {args.netlist}")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # A block is named after its module without the instance path that
    # synthesis appends, and numbered where one module is placed twice or more
    blocks = children(modules[TOP], modules)
    if not blocks:
        sys.exit(f"netlist_split: {TOP} places no module")
    count = defaultdict(int)
    for module, _ in blocks:
        count[module.split("$")[0]] += 1
    seen = defaultdict(int)
    names = {}
    for module, _ in blocks:
        base = module.split("$")[0]
        if count[base] > 1:
            names[module] = f"{base}_{seen[base]}"
            seen[base] += 1
        else:
            names[module] = base
    if len(set(names.values())) != len(names) or TOP in names.values():
        sys.exit("netlist_split: block names are not unique")

    def rename(lines):
        result = []
        for line in lines:
            found = MODULE.match(line) or INSTANCE.match(line)
            if found and plain(found.group(1)) in names:
                old = found.group(1)
                line = line.replace(old, names[plain(old)], 1)
            result.append(line)
        return result

    # One file per block with every module below it
    listing = []
    for module, instance in blocks:
        below = []
        stack = [module]
        while stack:
            current = stack.pop()
            below.append(current)
            stack.extend(child for child, _ in children(modules[current], modules))
        with open(out / f"{names[module]}.v", "w") as block_file:
            block_file.writelines(rename(modules[module]))
            for child in below[1:]:
                block_file.writelines(modules[child])
        listing.append(f"{names[module]:24} {instance:32} {len(below)}\n")

    with open(out / f"{TOP}.v", "w") as top_file:
        top_file.writelines(rename(modules[TOP]))
    with open(out / "blocks.txt", "w") as block_list:
        block_list.writelines(listing)


if __name__ == "__main__":
    main()
