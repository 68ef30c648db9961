# ============================================================================
# units.py : layout units of the elaborated layout top
# ============================================================================

import argparse
import collections
import hashlib
import re
import sys

CELL = re.compile(r"^(\s*cell )\\(\S+)")
NUMBER = re.compile(r"\$\d+")


def read_modules(path):
    modules = {}
    boxes = set()
    name = None
    body = []
    attributes = []
    with open(path) as rtlil:
        for line in rtlil:
            if name is None and line.startswith("attribute "):
                attributes.append(line)
            elif line.startswith("module "):
                name = line.split()[1][1:]
                body = []
                if any(attribute.startswith("attribute \\blackbox ") for attribute in attributes):
                    boxes.add(name)
                attributes = []
            elif name is not None and line.rstrip() == "end":
                modules[name] = body
                name = None
            elif name is not None:
                body.append(line)
    return modules, boxes


def definition(module):
    return module.split("$", 1)[0]


def children(modules, module):
    found = []
    for line in modules[module]:
        match = CELL.match(line)
        if match and match.group(2) in modules:
            found.append(match.group(2))
    return found


# Slang numbers its internal names across the whole read, so two instances
# of one parameterization differ only in those numbers and in the order
# they were given. The signature drops the numbers, sorts the lines and
# stands each submodule in by its own signature.
def signature(modules, module, cache):
    if module in cache:
        return cache[module]
    lines = []
    for line in modules[module]:
        match = CELL.match(line)
        if match and match.group(2) in modules:
            line = match.group(1) + signature(modules, match.group(2), cache) + line[match.end():]
        lines.append(NUMBER.sub("$", line))
    digest = hashlib.sha1("".join(sorted(lines)).encode()).hexdigest()[:16]
    cache[module] = definition(module) + "#" + digest
    return cache[module]


# The unit's first instance and the modules below it, renamed to plain
# names, with each child unit left as a black box of its ports only
def write_unit(modules, boxes, unit, first, cut, path):
    names = {first: unit}
    order = [first]
    for module in order:
        if module in cut:
            continue
        for child in children(modules, module):
            if child in boxes:
                names[child] = child
            elif child in cut and child not in names:
                names[child] = f"pnr_cut__{definition(child)}__{len(names)}"
                order.append(child)
            elif child not in names:
                names[child] = f"{definition(child)}__{len(names)}"
                order.append(child)
    with open(path, "w") as out:
        for module in order:
            if module in cut or module in boxes:
                out.write("attribute \\blackbox 1\n")
                out.write(f"module \\{names[module]}\n")
                for line in modules[module]:
                    if line.startswith("  wire ") and re.search(r" (input|output|inout) \d+ ", line):
                        out.write(line)
                    elif line.startswith("  parameter "):
                        out.write(line)
                out.write("end\n")
                continue
            out.write(f"module \\{names[module]}\n")
            for line in modules[module]:
                match = CELL.match(line)
                if match and match.group(2) in names:
                    line = f"{match.group(1)}\\{names[match.group(2)]}{line[match.end():]}"
                out.write(line)
            out.write("end\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtlil")
    parser.add_argument("top")
    parser.add_argument("out_dir")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--whole", nargs="*", default=[])
    args = parser.parse_args()

    modules, boxes = read_modules(args.rtlil)
    units = args.units
    errors = []
    for unit in args.whole:
        if unit not in units:
            errors.append(f"{unit} is laid out whole but is not a unit")
    if args.top not in units:
        errors.append(f"the top {args.top} is not a unit")

    # Walk every instance, each owned by its nearest unit. A unit laid out
    # whole keeps every module below it, units elsewhere among them.
    instances = collections.defaultdict(list)
    owned = collections.defaultdict(lambda: collections.defaultdict(int))
    cut = collections.defaultdict(set)
    stack = [(args.top, None)]
    while stack:
        module, owner = stack.pop()
        if module not in modules:
            continue
        name = definition(module)
        whole = owner is not None and definition(owner) in args.whole
        if name in units and not whole:
            instances[name].append(module)
            if owner is not None:
                cut[owner].add(module)
                owned[owner][name + "*"] += 1
            owner = module
        if owner is None:
            errors.append(f"{module} belongs to no unit")
            continue
        owned[owner][name] += 1
        for child in children(modules, module):
            stack.append((child, owner))

    # One layout stands for every instance of one parameterization of a
    # unit. The second and later parameterizations are laid out as
    # <unit>__v<n>, in the order of their first module's name.
    cache = {}
    rows = []
    listing = {}
    layouts = []
    for unit in units:
        if not instances[unit]:
            errors.append(f"unit {unit} has no instance in {args.top}")
            continue
        groups = collections.defaultdict(list)
        for module in sorted(instances[unit]):
            groups[signature(modules, module, cache)].append(module)
        ordered = sorted(groups.values(), key=lambda group: group[0])
        for index, group in enumerate(ordered):
            name = unit if index == 0 else f"{unit}__v{index + 1}"
            first = group[0]
            first_cut = sorted(module for module in cut[first])
            rows.append((name, len(group), len(ordered), len(first_cut), first))
            listing[name] = owned[first]
            layouts.append(name)
            write_unit(modules, boxes, name, first, cut[first], f"{args.out_dir}/{name}.rtlil")

    with open(f"{args.out_dir}/layouts.txt", "w") as out:
        for name in layouts:
            out.write(name + "\n")

    with open(f"{args.out_dir}/units.txt", "w") as out:
        out.write(f"{'unit':<22} {'instances':>9} {'variants':>8} {'cut':>5}  module laid out\n")
        for unit, count, variants, cut_count, first in rows:
            out.write(f"{unit:<22} {count:>9} {variants:>8} {cut_count:>5}  {first}\n")
        out.write("\nmodules per unit (instances, units cut out marked *)\n")
        for unit, _, _, _, _ in rows:
            parts = [f"{name} x{count}" for name, count in sorted(listing[unit].items())]
            out.write(f"{unit:<22} {', '.join(parts)}\n")

    with open(f"{args.out_dir}/units.txt") as report:
        sys.stdout.write(report.read())
    for error in errors:
        print(f"FAIL: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
