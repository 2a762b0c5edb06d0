#!/usr/bin/env python3
"""Line and branch coverage of rtl/*.sv from a merged Verilator coverage database.

usage: report.py MERGED_DAT MERGED_INFO EXCLUSIONS TARGET_PERCENT

Lines are the DA records that verilator_coverage writes into the lcov file. Branches are the
v_branch points of the database (if, else, case items and the arms of ?:), counted once per
source position whatever the number of instances or builds that hold them. Bins are the
covergroup bins of the files under dv/coverage, merged by file and bin name over every
instance and build. The bins that the covergroups declare are read from their sources, with
array bins sized for the gateway build, and every one of them must be in the database. Exit
status 1 when the line or branch total is below the target, when a declared bin is not in
the database or a bin in the database is not declared, or when a bin that no exclusion lists
was not hit.
"""
import collections
import fnmatch
import glob
import re
import sys


def load_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 3 or not fields[2].strip():
                sys.exit(f"{path}:{number}: expected file, lines and reason separated by tabs")
            rules.append(tuple(fields))
    return rules


def bin_rules(rules):
    """The bin rules: 'bin /re/' takes an unreachable bin out of the total, and
    'missed /re/' keeps a bin in the total but lists its miss with a reason."""
    result = []
    for names, lines, reason in rules:
        kind, _, pattern = lines.partition(" ")
        if kind in ("bin", "missed"):
            if not (pattern.startswith("/") and pattern.endswith("/")):
                sys.exit(f"bin rule without /pattern/: {names} {lines}")
            result.append([names, kind, re.compile(pattern[1:-1]), reason, 0])
    return result


def excluded_lines(rules):
    """Map each file to the set of its excluded line numbers.

    A rule names a file or a glob and either a line range (10-20), a pattern (/re/) or a
    block (/start/,/end/) running from a line that matches start to the next that matches end.
    """
    result = collections.defaultdict(set)
    for names, lines, _reason in rules:
        if lines.split(" ")[0] in ("bin", "missed"):
            continue
        found = 0
        for name in sorted(glob.glob(names)):
            with open(name, encoding="utf-8") as handle:
                source = handle.read().split("\n")
            block = re.fullmatch(r"/(.*)/,/(.*)/", lines)
            if block:
                start, end = re.compile(block.group(1)), re.compile(block.group(2))
                hits, inside = set(), False
                for number, text in enumerate(source, 1):
                    inside = inside or bool(start.search(text))
                    if inside:
                        hits.add(number)
                        inside = not end.search(text)
            elif lines.startswith("/") and lines.endswith("/"):
                pattern = re.compile(lines[1:-1])
                hits = {n for n, text in enumerate(source, 1) if pattern.search(text)}
            else:
                first, _, last = lines.partition("-")
                hits = set(range(int(first), int(last or first) + 1))
            found += len(hits)
            result[name] |= hits
        if not found:
            sys.exit(f"exclusion matches nothing: {names} {lines}")
    return result


def package_constants():
    """Integer localparams of the RTL packages, for the bounds of array bins."""
    values = {}
    for name in ("rtl/rdm_pkg.sv", "rtl/rdm_regs_pkg.sv"):
        with open(name, encoding="utf-8") as handle:
            for match in re.finditer(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", handle.read()):
                try:
                    values[match.group(1)] = int(eval(match.group(2), {}, dict(values)))
                except Exception:
                    pass
    values["LANES"] = values["GW_LANES"]
    return values


def declared_bins(path, constants):
    """Bin labels (group.point.bin) that the covergroups of one file declare."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    labels = set()
    for group in re.finditer(r"^\s*covergroup\s+(\w+).*?endgroup", text, re.S | re.M):
        name, body = group.group(1), group.group(0)
        points = {}
        for point in re.finditer(r"(\w+)\s*:\s*coverpoint\b[^{;]*\{(.*?)\n\s*\}", body, re.S):
            bins = []
            for item in re.finditer(r"bins\s+(\w+)(\[\])?\s*=\s*\{(.*?)\};", point.group(2), re.S):
                if not item.group(2):
                    bins.append(item.group(1))
                    continue
                bounds = re.fullmatch(r"\s*\[\s*(.+?)\s*:\s*(.+?)\s*\]\s*", item.group(3))
                if not bounds:
                    sys.exit(f"{path}: array bin {item.group(1)} without a plain range")
                low, high = (int(eval(b.replace("/", "//"), {}, constants)) for b in bounds.groups())
                bins += [f"{item.group(1)}[{v}]" for v in range(low, high + 1)]
            if not bins:
                sys.exit(f"{path}: coverpoint {point.group(1)} of {name} declares no bins")
            points[point.group(1)] = bins
            labels.update(f"{name}.{point.group(1)}.{b}" for b in bins)
        for cross in re.finditer(r"(\w+)\s*:\s*cross\s+([\w\s,]+);", body):
            combos = [""]
            for member in (m.strip() for m in cross.group(2).split(",")):
                if member not in points:
                    sys.exit(f"{path}: cross {cross.group(1)} of {name} names no coverpoint {member}")
                combos = [f"{c}_x_{b}" if c else b for c in combos for b in points[member]]
            labels.update(f"{name}.{cross.group(1)}.{c}" for c in combos)
        if not points:
            sys.exit(f"{path}: covergroup {name} declares no coverpoint")
    return labels


def load_points(path):
    points = collections.defaultdict(int)
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = record.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            kind = fields.get("page", "").split("/")[0]
            if kind == "v_covergroup":
                key = (kind, fields.get("f", ""), 0, "", fields.get("h", ""))
            else:
                key = (kind, fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                       fields.get("o", ""))
            if kind == "v_user":
                key += (fields.get("h", ""),)
            points[key] += int(match.group(2))
    return points


def load_lines(path):
    lines = collections.defaultdict(dict)
    name = None
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("SF:"):
                name = text[3:].strip()
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                lines[name][int(number)] = max(lines[name].get(int(number), 0), int(count))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    dat, info, exclusions, target = sys.argv[1:5]
    target = float(target)
    rules = load_exclusions(exclusions)
    skip = excluded_lines(rules)
    bin_skip = bin_rules(rules)
    lines = load_lines(info)
    points = load_points(dat)
    constants = package_constants()
    declared = {}
    for name in sorted(glob.glob("dv/coverage/rdm_cov_*.sv")):
        declared[name] = declared_bins(name, constants)
    present = collections.defaultdict(set)
    for (kind, name, _number, _column, label, *_), _count in points.items():
        if kind == "v_covergroup":
            present[name].add(label)
    unread = [f"bin not in the database: {name} {label}" for name in declared
              for label in sorted(declared[name] - present[name])]
    unread += [f"bin in the database but not declared: {name} {label}" for name in present
               for label in sorted(present[name] - declared.get(name, set()))]

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name, counts in lines.items():
        if not name.startswith("rtl/"):
            continue
        for number, count in counts.items():
            if number in skip[name]:
                continue
            table[name][1] += 1
            table[name][0] += count > 0
    missed = []
    user = [0, 0]
    groups = collections.defaultdict(lambda: [0, 0, 0, 0])
    open_bins = []
    wrong = []
    for (kind, name, number, column, label, *_), count in sorted(points.items()):
        if kind == "v_covergroup":
            group = (name, label.split(".")[0])
            rule = next((r for r in bin_skip if fnmatch.fnmatch(name, r[0])
                         and r[2].search(label)), None)
            if rule:
                rule[4] += 1
            if rule and rule[1] == "bin":
                groups[group][2] += 1
                if count:
                    wrong.append(f"excluded bin hit: {name} {label} ({count})")
                continue
            groups[group][1] += 1
            groups[group][0] += count > 0
            if count == 0 and rule:
                groups[group][3] += 1
                missed.append(f"listed bin  {name} {label}: {rule[3]}")
            elif count == 0:
                open_bins.append(f"bin    {name} {label}")
            continue
        if kind == "v_user":
            user[1] += 1
            user[0] += count > 0
            if count == 0:
                missed.append(f"cover  {name}:{number} {label}")
        if kind != "v_branch" or not name.startswith("rtl/") or number in skip[name]:
            continue
        table[name][3] += 1
        table[name][2] += count > 0
        if count == 0:
            missed.append(f"branch {name}:{number}:{column} {label}")

    total = [sum(row[i] for row in table.values()) for i in range(4)]
    print(f"{'file':36} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for name in sorted(table):
        row = table[name]
        print(f"{name:36} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):6.1f} "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):6.1f}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':36} {total[0]:>6}/{total[1]:<6} {line_pct:6.1f} "
          f"{total[2]:>6}/{total[3]:<6} {branch_pct:6.1f}")
    print(f"excluded lines: {sum(len(v) for v in skip.values())} in {sum(1 for v in skip.values() if v)} files")
    print(f"cover properties hit: {user[0]} of {user[1]}")
    print()
    print(f"{'covergroup':56} {'bins hit':>13} {'listed':>7} {'excluded':>9}")
    for (name, group), row in sorted(groups.items()):
        print(f"{name + ' ' + group:56} {row[0]:>6}/{row[1]:<6} {row[3]:>7} {row[2]:>9}")
    bins = [sum(row[i] for row in groups.values()) for i in range(4)]
    print(f"{'total':56} {bins[0]:>6}/{bins[1]:<6} {bins[3]:>7} {bins[2]:>9}")
    print(f"target: {target:.0f}% of lines and of branches, every bin hit or listed")
    for rule in bin_skip:
        if rule[4] == 0:
            print(f"exclusion matches no bin: {rule[0]} {rule[1]} /{rule[2].pattern}/")
    for text in unread:
        print(text)
    for text in wrong:
        print(text)
    for text in missed:
        print(f"missed {text}")
    for text in open_bins:
        print(f"missed {text}")
    unused = [rule for rule in bin_skip if rule[4] == 0]
    ok = (line_pct >= target and branch_pct >= target and total[1] > 0 and not open_bins
          and bins[1] > 0 and not unused and not wrong and not unread)
    print("coverage target met" if ok else "coverage target not met")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
