"""Cells, area and worst slack by unit from a Yosys stat report and the report of syn/sta.tcl.

usage: summary.py STAT TIMING TOP PARAMS MEMORY
"""
import re
import sys


def unit_of(module, top):
    m = re.search(r"\.u_top\.([A-Za-z0-9_]+)", module)
    if m:
        return m.group(1)
    if re.search(r"\.u_top$", module):
        return "rdm_top"
    return top


def read_stat(path, top):
    # a top that only connects blackboxed parts has no cells of its own
    units = {top: {"cells": 0, "area": 0.0, "macros": 0}}
    module = None
    seen = False
    with open(path) as f:
        for line in f:
            m = re.match(r"=== (.+) ===", line.strip())
            if m:
                module = m.group(1).lstrip("\\")
                if module == "design hierarchy":
                    module = None
                seen = True
                continue
            # leaf cells only, so submodule instances are not counted twice
            m = re.match(r"\s+(\d+)\s+([0-9.Ee+-]+)\s+(\S+_ASAP7_\S+|fakeram\S+)$", line)
            if m and module:
                unit = units.setdefault(unit_of(module, top), {"cells": 0, "area": 0.0, "macros": 0})
                unit["cells"] += int(m.group(1))
                unit["area"] += float(m.group(2))
                if m.group(3).startswith("fakeram"):
                    unit["macros"] += int(m.group(1))
    return units if seen else {}


def read_timing(path):
    with open(path) as f:
        text = f.read()
    m = re.search(r"worst_slack_ps (\S+)", text)
    if not m:
        sys.exit("summary: no worst slack in the timing report")
    slacks = {}
    for u in re.finditer(r"^unit (\S+) (\S+) (\d+) (\S+)$", text, re.M):
        slacks[u.group(1)] = (float(u.group(2)), int(u.group(3)), u.group(4))
    paths = text[text.find("Startpoint"):] if "Startpoint" in text else ""
    starts = {}
    for p in re.finditer(r"^Startpoint: (\S+).*?^Endpoint: (\S+)", paths, re.M | re.S):
        starts[p.group(2)] = p.group(1)
    return float(m.group(1)), slacks, starts, paths


def main():
    stat, timing, top, params, memory = sys.argv[1:6]
    units = read_stat(stat, top)
    if not units:
        sys.exit("summary: no cells in the stat report")
    slack, slacks, starts, paths = read_timing(timing)
    print(f"top {top} {params.strip()}".rstrip())
    print(f"synthesis {memory.strip()}")
    print(f"{'unit':24s} {'cells':>9s} {'area um2':>11s} {'macros':>6s} {'slack ps':>9s} {'failing':>7s}"
          "  worst startpoint -> endpoint")
    for name in sorted(set(units) | set(slacks), key=lambda n: -units.get(n, {}).get("area", 0)):
        u = units.get(name, {"cells": 0, "area": 0.0, "macros": 0})
        s = slacks.get(name, (float("nan"), 0, "-"))
        # the report names an endpoint by its instance, without the pin
        start = starts.get(s[2], starts.get(s[2].rsplit("/", 1)[0], "-"))
        print(f"{name:24s} {u['cells']:9d} {u['area']:11.1f} {u['macros']:6d} {s[0]:9.1f} {s[1]:7d}  {start} -> {s[2]}")
    print(f"{'total':24s} {sum(u['cells'] for u in units.values()):9d} "
          f"{sum(u['area'] for u in units.values()):11.1f} {sum(u['macros'] for u in units.values()):6d}")
    if abs(slack) < 1e9:
        print(f"worst slack {slack:.1f} ps at 2778 ps, slow corner, data pins")
    else:
        print("no timed path")
    print()
    print(paths)


if __name__ == "__main__":
    main()
