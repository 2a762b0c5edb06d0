"""Summarize a Yosys hierarchical stat report and an OpenSTA report of one build."""
import re
import sys


def read_stat(path):
    units = {}
    module = None
    top_area = None
    with open(path) as f:
        for line in f:
            m = re.match(r"=== (\S+) ===", line.strip())
            if m:
                module = m.group(1)
                continue
            m = re.search(r"Chip area for (top )?module '?\\?([^':]+)'?: ([0-9.]+)", line)
            if m:
                if m.group(1):
                    top_area = float(m.group(3))
                elif module:
                    units.setdefault(module, {})["area"] = float(m.group(3))
                continue
            m = re.match(r"\s+(?:Number of cells:\s+|)(\d+)\s+(?:[0-9.E+-]+\s+)?cells$", line) or \
                re.match(r"\s+Number of cells:\s+(\d+)", line)
            if m and module and "cells" not in units.get(module, {}):
                units.setdefault(module, {})["cells"] = int(m.group(1))
    return units, top_area


def read_timing(path):
    with open(path) as f:
        text = f.read()
    m = re.search(r"worst_slack_ps (\S+)", text)
    if not m:
        sys.exit("summary: no worst slack in the timing report")
    return float(m.group(1)), text


def main():
    units, top_area = read_stat(sys.argv[1])
    if not units:
        sys.exit("summary: no module in the stat report")
    slack, timing = read_timing(sys.argv[2])
    print(f"{'module':40s} {'cells':>9s} {'area um2':>12s}")
    for name, v in sorted(units.items(), key=lambda kv: -kv[1].get("area", 0)):
        print(f"{name:40s} {v.get('cells', 0):9d} {v.get('area', 0):12.1f}")
    if top_area is not None:
        print(f"total area with hierarchy {top_area:.1f} um2")
    print(f"worst slack {slack:.1f} ps at 2778 ps")
    start = timing.find("Endpoint")
    if start >= 0:
        print(timing[start:start + 4000])


if __name__ == "__main__":
    main()
