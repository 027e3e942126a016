#!/usr/bin/env python3
"""Units of the whole-block run and the parameters of their instances.

Reads the JSON tree that Verilator writes with --json-only for the top and
prints one line per unit module instantiated in it: the module, the instance
and every parameter of that instance's elaborated module as NAME=VALUE, so
that the unit can be synthesized alone as it stands in the block.
"""

import argparse
import glob
import json
import re
import sys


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
        sys.exit(f"olt_units: cannot read the constant {text}")
    return int(match.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(1)])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tree_dir", help="folder of Verilator's --json-only output")
    parser.add_argument("top", help="top module")
    parser.add_argument("units", nargs="+", help="unit modules")
    args = parser.parse_args()

    trees = glob.glob(f"{args.tree_dir}/*.tree.json")
    if len(trees) != 1:
        sys.exit(f"olt_units: expected one tree in {args.tree_dir}, found {len(trees)}")
    with open(trees[0]) as handle:
        tree = json.load(handle)

    modules = {}
    walk(tree, lambda node: modules.__setitem__(node["addr"], node) if node.get("type") == "MODULE" else None)
    tops = [module for module in modules.values() if module.get("origName") == args.top]
    if len(tops) != 1:
        sys.exit(f"olt_units: expected one module {args.top}, found {len(tops)}")

    cells = []
    for statement in tops[0].get("stmtsp", []):
        walk(statement, lambda node: cells.append(node) if node.get("type") == "CELL" else None)
    seen = set()
    for cell in cells:
        child = modules[cell["modp"]]
        name = child["origName"]
        if name not in args.units:
            continue
        params = []

        def found(node):
            if node.get("type") == "VAR" and node.get("isGParam") and node.get("valuep"):
                params.append(f"{node['name']}={constant(node['valuep'][0]['name'])}")

        for statement in child.get("stmtsp", []):
            walk(statement, found)
        print(" ".join([name, cell["name"]] + params))
        seen.add(name)
    missing = sorted(set(args.units) - seen)
    if missing:
        sys.exit(f"olt_units: no instance of {' '.join(missing)} in {args.top}")


if __name__ == "__main__":
    main()
