#!/usr/bin/env python3
"""RAM bits under each unit instance of a top, from the elaborated design.

Reads the JSON tree that Verilator writes with --json-only and sums
WIDTH x DEPTH of every RAM wrapper below each instance of the top, printing
one line per instance: the instance's module, its RAM bits and RAM count.
"""

import argparse
import glob
import json
import re
import sys

RAM_MODULES = ("cw_ram_sp", "cw_ram_1r1w")


def walk(node, found):
    if isinstance(node, dict):
        found(node)
        for value in node.values():
            if isinstance(value, (dict, list)):
                walk(value, found)
    elif isinstance(node, list):
        for item in node:
            walk(item, found)


def constant(text):
    match = re.fullmatch(r"\d*'s?([hdb])([0-9a-fA-F_]+)", text)
    if not match:
        sys.exit(f"ram_bits: cannot read the constant {text}")
    return int(match.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(1)])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tree_dir", help="folder of Verilator's --json-only output")
    parser.add_argument("top", help="top module")
    args = parser.parse_args()

    trees = glob.glob(f"{args.tree_dir}/*.tree.json")
    if len(trees) != 1:
        sys.exit(f"ram_bits: expected one tree in {args.tree_dir}, found {len(trees)}")
    with open(trees[0]) as handle:
        tree = json.load(handle)

    modules = {}
    walk(tree, lambda node: modules.__setitem__(node["addr"], node) if node.get("type") == "MODULE" else None)

    def cells_of(module):
        cells = []

        def found(node):
            if node.get("type") == "CELL":
                cells.append(node)

        for statement in module.get("stmtsp", []):
            walk(statement, found)
        return cells

    def ram_size(module):
        params = {}

        def found(node):
            if node.get("type") == "VAR" and node.get("isGParam") and node.get("valuep"):
                params[node["name"]] = constant(node["valuep"][0]["name"])

        for statement in module.get("stmtsp", []):
            walk(statement, found)
        if "WIDTH" not in params or "DEPTH" not in params:
            sys.exit(f"ram_bits: no WIDTH or DEPTH on {module['name']}")
        return params["WIDTH"] * params["DEPTH"]

    memo = {}

    def rams_below(module):
        if module["addr"] in memo:
            return memo[module["addr"]]
        if module.get("origName") in RAM_MODULES:
            result = (ram_size(module), 1)
        else:
            bits, count = 0, 0
            for cell in cells_of(module):
                child = modules.get(cell.get("modp"))
                if child is None:
                    sys.exit(f"ram_bits: instance {cell['name']} has no module")
                child_bits, child_count = rams_below(child)
                bits += child_bits
                count += child_count
            result = (bits, count)
        memo[module["addr"]] = result
        return result

    tops = [module for module in modules.values() if module.get("origName") == args.top]
    if len(tops) != 1:
        sys.exit(f"ram_bits: expected one module {args.top}, found {len(tops)}")
    for cell in cells_of(tops[0]):
        child = modules[cell["modp"]]
        bits, count = rams_below(child)
        print(f"ram {child['origName']} {bits} {count}")


if __name__ == "__main__":
    main()
