#!/usr/bin/env python3
"""Design the Farrow branch coefficients of rdm_interp and write rtl/rdm_interp_coef_pkg.sv.

The branch filters are fitted by weighted least squares to an ideal fractional
delay over the band of the matched-filter output at 2.4 samples per symbol,
then quantized. The script also derives the Horner operand scaling from the
worst-case gains and prints the accuracy figures quoted in doc/units/interp.rst.
"""

import argparse
import pathlib

import numpy as np
from scipy import linalg

TAPS = 8
PRE = 3
BRANCHES = 4
SMP_W = 12
COEF_W = 16
COEF_FRAC = 14
BRANCH_FRAC = 14
HORNER_W = 16
MU_W = 16
OUT_W = 16
OUT_FRAC = 3
DESIGN_SPS = 2.4
DESIGN_ROLLOFFS = (0.05, 0.35)
FIT_BAND = 0.3
OFFSETS = np.arange(TAPS) - PRE


def rc_psd(freq, sps, rolloff):
    """Power spectrum of a raised-cosine shaped signal, unit in the flat band."""
    f = np.abs(freq)
    f1 = (1 - rolloff) / (2 * sps)
    f2 = (1 + rolloff) / (2 * sps)
    edge = 0.5 * (1 + np.cos(np.pi * sps / rolloff * (f - f1)))
    amp = np.where(f <= f1, 1.0, np.where(f >= f2, 0.0, edge))
    return amp**2


def response(coef, freq, mu):
    """Interpolator response minus the ideal delay, on a grid of freq by mu."""
    f, m = np.meshgrid(freq, mu, indexing="ij")
    resp = np.zeros(f.shape, complex)
    for k in range(TAPS):
        taps = sum(coef[b, k] * m**b for b in range(BRANCHES))
        resp += taps * np.exp(2j * np.pi * f * (OFFSETS[k] - m))
    return resp - 1


def design():
    freq = np.linspace(0, FIT_BAND, 400)
    mu = (np.arange(64) + 0.5) / 64
    f, m = (a.ravel() for a in np.meshgrid(freq, mu, indexing="ij"))
    weight = np.sqrt(sum(rc_psd(f, DESIGN_SPS, a) for a in DESIGN_ROLLOFFS))

    # branch 0 is fixed to the base sample, so mu = 0 returns it exactly
    cols = []
    index = []
    for b in range(1, BRANCHES):
        for k in range(TAPS):
            cols.append(m**b * np.exp(2j * np.pi * f * (OFFSETS[k] - m)))
            index.append((b, k))
    a = np.array(cols).T
    target = 1 - np.exp(-2j * np.pi * f * m)
    a_real = np.vstack([a.real, a.imag]) * np.concatenate([weight, weight])[:, None]
    t_real = np.concatenate([target.real, target.imag]) * np.concatenate([weight, weight])
    sol = linalg.lstsq(a_real, t_real)[0]

    coef = np.zeros((BRANCHES, TAPS))
    coef[0, PRE] = 1.0
    for value, (b, k) in zip(sol, index):
        coef[b, k] = value
    return coef


def csd(value):
    """Canonical signed-digit masks (plus, minus) of an integer."""
    plus = 0
    minus = 0
    bit = 0
    v = value
    while v != 0:
        if v & 1:
            digit = 2 - (v & 3)
            if digit > 0:
                plus |= 1 << bit
            else:
                minus |= 1 << bit
            v -= digit
        v >>= 1
        bit += 1
    assert plus - minus == value and plus & minus == 0
    return plus, minus


def partial_gains(coef):
    """Worst-case sum of |tap| of each Horner partial over every 16-bit mu."""
    mu = np.arange(1 << MU_W) / (1 << MU_W)
    part = np.repeat(coef[BRANCHES - 1][:, None], mu.size, axis=1)
    gains = [np.abs(part).sum(0).max()]
    for b in range(BRANCHES - 2, -1, -1):
        part = part * mu + coef[b][:, None]
        gains.append(np.abs(part).sum(0).max())
    return gains[::-1]


def horner_frac(gain, carried):
    """Fraction bits of a 16-bit Horner operand holding full-scale input times gain."""
    bound = (1 << (SMP_W - 1)) * gain + carried
    frac = HORNER_W - 1
    while bound >= (1 << (HORNER_W - 1 - frac)) - 1:
        frac -= 1
    return frac


def accuracy(coef):
    freq = np.linspace(-0.5, 0.5, 800, endpoint=False) + 0.5 / 800
    mu = np.arange(0, 1 << MU_W, 257) / (1 << MU_W)
    err2 = np.abs(response(coef, freq, mu)) ** 2
    rows = []
    for sps in (2.4, 3.3, 4.8):
        for rolloff in (0.05, 0.35):
            psd = rc_psd(freq, sps, rolloff)[:, None]
            rel = (err2 * psd).sum() / (psd.sum() * mu.size)
            band = (1 + rolloff) / (2 * sps)
            peak = np.abs(response(coef, np.linspace(0, band, 200), mu)).max()
            rows.append((sps, rolloff, 10 * np.log10(rel), 20 * np.log10(peak)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    root = pathlib.Path(__file__).resolve().parent.parent
    parser.add_argument("--out", default=root / "rtl" / "rdm_interp_coef_pkg.sv")
    args = parser.parse_args()

    coef_real = design()
    coef_int = np.round(coef_real * (1 << COEF_FRAC)).astype(int)
    assert np.abs(coef_int).max() < (1 << (COEF_W - 1))
    coef_q = coef_int / (1 << COEF_FRAC)

    # operand scaling with room for the carried rounding errors (input units)
    gains = partial_gains(coef_q)
    fracs = {}
    carried = 0.0
    for b in range(BRANCHES - 1, 0, -1):
        fracs[b] = horner_frac(gains[b], carried)
        carried += 2.0 ** -(fracs[b] + 1) + 2.0 ** -BRANCH_FRAC
    out_bound = (1 << (SMP_W - 1)) * gains[0] + carried + 2.0 ** -(OUT_FRAC + 1)
    assert out_bound < (1 << (OUT_W - 1 - OUT_FRAC)) - 2.0 ** -OUT_FRAC, out_bound

    # branch sums, including the rounding constant, in BRANCH_FRAC fraction bits
    branch_bound = max(
        (1 << (SMP_W - 1)) * np.abs(coef_int[b]).sum() + (1 << BRANCH_FRAC) for b in range(BRANCHES)
    )
    branch_w = int(np.ceil(np.log2(branch_bound + 1))) + 1
    assert branch_w <= 32

    rows = accuracy(coef_q)
    rows_ideal = accuracy(coef_real)
    print("branch gains (sum |c|):", " ".join(f"{np.abs(coef_q[b]).sum():.4f}" for b in range(BRANCHES)))
    print("horner partial gains:", " ".join(f"{g:.4f}" for g in gains))
    print("horner fraction bits:", " ".join(f"b{b}={fracs[b]}" for b in sorted(fracs)))
    print(f"branch width {branch_w}, output bound {out_bound:.3f} input units")
    print("csd digits per branch:", [sum(bin(p).count("1") + bin(n).count("1") for p, n in map(csd, coef_int[b])) for b in range(BRANCHES)])
    print(" sps  rolloff  rms error dB (quantized, ideal)  peak in band dB")
    for (sps, rolloff, rel, peak), (_, _, rel_i, _) in zip(rows, rows_ideal):
        print(f"{sps:4.1f}  {rolloff:5.2f}    {rel:7.2f} {rel_i:7.2f}     {peak:7.2f}")

    lines = []
    lines.append("// generated by scripts/farrow_coef.py, do not edit by hand")
    lines.append("package rdm_interp_coef_pkg;")
    lines.append("")
    lines.append(f"  localparam int FARROW_TAPS = {TAPS};")
    lines.append(f"  localparam int FARROW_PRE = {PRE};")
    lines.append(f"  localparam int FARROW_BRANCHES = {BRANCHES};")
    lines.append(f"  localparam int FARROW_COEF_W = {COEF_W};")
    lines.append(f"  localparam int FARROW_COEF_FRAC = {COEF_FRAC};")
    lines.append("  localparam int FARROW_CSD_W = FARROW_COEF_W + 1;")
    lines.append(f"  localparam int BRANCH_W = {branch_w};")
    lines.append(f"  localparam int BRANCH_FRAC = {BRANCH_FRAC};")
    lines.append(f"  localparam int HORNER_W = {HORNER_W};")
    for b in range(BRANCHES - 1, 0, -1):
        lines.append(f"  localparam int HORNER{b}_FRAC = {fracs[b]};")
    lines.append(f"  localparam int OUT_FRAC = {OUT_FRAC};")
    lines.append("")
    lines.append("  // branch coefficients, [branch][tap], tap 0 is the oldest sample")
    lines.append("  localparam int FARROW_COEF[FARROW_BRANCHES][FARROW_TAPS] = '{")
    for b in range(BRANCHES):
        vals = ", ".join(f"{v}" for v in coef_int[b])
        sep = "," if b < BRANCHES - 1 else ""
        lines.append(f"      '{{{vals}}}{sep}")
    lines.append("  };")
    for name, pick in (("PLUS", 0), ("MINUS", 1)):
        lines.append("")
        lines.append(f"  // signed-digit {name.lower()} masks of the coefficients")
        lines.append(f"  localparam logic [FARROW_CSD_W-1:0] FARROW_{name}[FARROW_BRANCHES][FARROW_TAPS] = '{{")
        for b in range(BRANCHES):
            vals = ", ".join(f"17'h{csd(int(v))[pick]:05x}" for v in coef_int[b])
            sep = "," if b < BRANCHES - 1 else ""
            lines.append(f"      '{{{vals}}}{sep}")
        lines.append("  };")
    lines.append("")
    lines.append("endpackage")
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
