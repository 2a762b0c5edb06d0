#!/usr/bin/env python3
"""Give each register of the mutated copy the initial value of the same register of the original.

usage: aig_tie_init.py IN.aag IN.map OUT.aag [UNTIED]

The miter is written by write_aiger -zinit -ascii -map, which gives every register without an
initial value an input of its own for that value. Registers of u_gate take the input of the
register with the same name and bit in u_gold, so the two copies start from the same arbitrary
state. Registers whose name, without the instance, matches the regular expression UNTIED keep
inputs of their own, so the two copies may start with different values in them.
"""
import re
import sys


def main(src, mapping, dst, untied=None):
    lines = open(src).read().split('\n')
    header = lines[0].split()
    m, i, l, o, a = (int(x) for x in header[1:6])
    inputs = [int(x) for x in lines[1:1 + i]]

    # init input index -> register name and bit
    names = {}
    for row in open(mapping):
        field = row.split()
        if len(field) == 4 and field[0] == 'init':
            names.setdefault(int(field[1]), set()).add((field[3], int(field[2])))
    gold = {}
    for index, keys in names.items():
        for name, bit in keys:
            if name.startswith('u_gold.'):
                gold[(name[len('u_gold.'):], bit)] = index
    alias = {}
    for index, keys in names.items():
        for name, bit in keys:
            if name.startswith('u_gate.'):
                if untied and re.fullmatch(untied, name[len('u_gate.'):]):
                    continue
                other = gold.get((name[len('u_gate.'):], bit))
                if other is not None and other != index:
                    alias[inputs[index]] = inputs[other]
    if not alias:
        sys.exit('no register of u_gate matched one of u_gold')

    # drop the tied inputs and number the variables again in their order, as ABC needs
    removed = {x >> 1 for x in alias}
    number = {}
    for var in range(1, m + 1):
        if var not in removed:
            number[var] = len(number) + 1

    def lit(value):
        value = int(value)
        base = value & ~1
        if base in alias:
            value = alias[base] | (value & 1)
        return str(2 * number[value >> 1] + (value & 1)) if value >= 2 else str(value)

    kept = [x for x in inputs if x not in alias]
    out = ['aag %d %d %d %d %d' % (len(number), len(kept), l, o, a)]
    out += [lit(x) for x in kept]
    body = lines[1 + i:1 + i + l + o + a]
    for row in body:
        out.append(' '.join(lit(x) for x in row.split()))
    open(dst, 'w').write('\n'.join(out) + '\n')
    print('%d initial values of u_gate tied to u_gold' % len(alias))


if __name__ == '__main__':
    main(*sys.argv[1:])
