#!/usr/bin/env python3
"""Independent filter designs for the testbench, checked against the RTL tables.

Writes the matched-filter coefficient sets that the top-level tests program
through the registers (run with --write), checks the Farrow table of rdm_interp_coef_pkg against
a cubic Lagrange reference and an independent least-squares fit, designs the
halfband prototype of the decimator, and prints theoretical uncoded QPSK BER.
"""

import argparse
import pathlib
import re
import sys

import numpy as np
from scipy import signal, special

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
MFILT_TAPS = 49
MFILT_FRAC = 15
MFILT_ROLLOFFS = (0.05, 0.10, 0.15, 0.20, 0.25, 0.30, 0.35)
MFILT_SPS = 2.4
ISI_SPAN = 36
NOISE_WEIGHT = 1e-2
STOP_WEIGHT = 1e-3
# cascade isi below the 38 dB mer target by at least this much
ISI_MARGIN_DB = 5.0
MER_TARGET_DB = 38.0
FARROW_TAPS = 8
FARROW_PRE = 3
FARROW_FRAC = 14


def rrc(t, rolloff):
    """Root-raised-cosine pulse at t symbol periods, unit energy."""
    t = np.asarray(t, float)
    out = np.empty_like(t)
    a = rolloff
    for i, u in enumerate(t):
        if abs(u) < 1e-9:
            out[i] = 1 - a + 4 * a / np.pi
        elif a > 0 and abs(abs(u) - 1 / (4 * a)) < 1e-9:
            out[i] = a / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * a))
                                       + (1 - 2 / np.pi) * np.cos(np.pi / (4 * a)))
        else:
            out[i] = (np.sin(np.pi * u * (1 - a)) + 4 * a * u * np.cos(np.pi * u * (1 + a))) / (
                np.pi * u * (1 - 16 * a * a * u * u))
    return out


def mfilt_design(rolloff, sps):
    """49-tap matched filter for the channel's root-raised-cosine pulse, s1.15.

    A plain truncated root-raised cosine spans only 20 symbols at 2.4 samples
    per symbol, and its cascade with the transmit pulse leaves about -29 dB of
    isi at roll-off 0.10. The symmetric taps are instead chosen by least squares
    to null the cascade at the symbol instants, with small penalties on the noise
    gain and on the stopband, and scaled to unit gain on the symbol peak."""
    m = np.arange(MFILT_TAPS) - MFILT_TAPS // 2
    fold = np.zeros((MFILT_TAPS, MFILT_TAPS // 2 + 1))
    fold[np.arange(MFILT_TAPS), np.abs(m)] = 1
    k = np.arange(-ISI_SPAN, ISI_SPAN + 1)
    cascade = np.array([rrc(j - m / sps, rolloff) for j in k]) @ fold
    centre = ISI_SPAN
    isi = np.delete(cascade, centre, axis=0)
    f = np.linspace((1 + rolloff) / (2 * sps) + 0.02, 0.5, 200)
    stop = np.cos(2 * np.pi * np.outer(f, m)) @ fold
    gram = isi.T @ isi + NOISE_WEIGHT * fold.T @ fold + STOP_WEIGHT * stop.T @ stop
    x = np.linalg.solve(gram, cascade[centre])
    h = fold @ (x / (cascade[centre] @ x))
    q = np.round(h * 2**MFILT_FRAC).astype(int)
    if np.max(np.abs(q)) > 2**MFILT_FRAC - 1:
        sys.exit("matched filter tap exceeds s1.15")
    return h, q


def mfilt_check(q, rolloff, sps):
    """Stopband, cascade isi and noise loss of the quantized filter.

    The cascade with the transmit pulse is evaluated in continuous time at the
    symbol instants, over 60 symbols either side, and the noise loss is against
    an ideal matched filter of unlimited length."""
    hq = q / 2**MFILT_FRAC
    m = np.arange(MFILT_TAPS) - MFILT_TAPS // 2
    w, resp = signal.freqz(hq, worN=4096, fs=sps)
    stop = np.abs(resp[w > (1 + rolloff) / 2 + 0.1])
    stop_db = 20 * np.log10(np.max(stop) / np.abs(resp[0]))
    c = np.array([np.sum(hq * rrc(k - m / sps, rolloff)) for k in range(-60, 61)])
    isi_db = 10 * np.log10(np.sum(np.delete(c, 60) ** 2) / c[60] ** 2)
    ideal = rrc(np.arange(-4000, 4001) / sps, rolloff)
    loss_db = 10 * np.log10(np.sum(ideal**2) * np.sum(hq**2) / c[60] ** 2)
    return stop_db, isi_db, loss_db


def read_coef_widths():
    text = (ROOT / "rtl" / "rdm_pkg.sv").read_text()
    body = text[text.index("MFILT_COEF_W[MFILT_COEFS]"):]
    body = body[body.index("'{"): body.index("};")]
    return [int(v) for v in re.findall(r"\d+", body)]


def plain_rrc(rolloff, sps):
    """Truncated root-raised cosine scaled to unit gain on the symbol peak, as the
    testbench's rate runs load it, s1.15."""
    t = rrc((np.arange(MFILT_TAPS) - MFILT_TAPS // 2) / sps, rolloff)
    return np.floor(t / np.sum(t * t) * 2**MFILT_FRAC + 0.5).astype(int)


def coef_width_check(widths):
    """Every set for roll-off 0.05 to 0.35 at 2.4 to 4.8 samples per symbol fits the
    coefficient widths of the RTL, on a grid (the least-squares designs on a coarser one)."""
    limit = np.array([2 ** (w - 1) for w in widths])
    failures = 0
    grids = (
        ("least-squares", lambda r, sps: mfilt_design(r, sps)[1],
         np.arange(0.05, 0.3501, 0.025), np.arange(2.4, 4.8001, 0.1)),
        ("plain", plain_rrc, np.arange(0.05, 0.3501, 0.01), np.arange(2.4, 4.8001, 0.02)),
    )
    for name, design, rolloffs, rates in grids:
        worst = 0.0
        for rolloff in rolloffs:
            for sps in rates:
                q = design(round(rolloff, 4), round(sps, 4))[: MFILT_TAPS // 2 + 1]
                over = (q >= limit) | (q < -limit)
                if over.any():
                    k = int(np.argmax(over))
                    if failures < 5:
                        print(f"  {name} set r {rolloff:.3f} sps {sps:.2f}: "
                              f"coef[{k}] = {q[k]} outside {widths[k]} bits")
                    failures += 1
                worst = max(worst, np.max(np.where(q < 0, -q / limit, (q + 1) / limit)))
        print(f"coefficient widths, {name} sets: fullest tap at {worst:.3f} of its range")
    return failures


def write_mfilt(path, q, rolloff, sps):
    lines = [
        "# generated by dv/scripts/design_filters.py --write, do not edit by hand",
        f"# 49-tap matched filter for the root-raised-cosine pulse, roll-off {rolloff}, "
        f"{sps} samples per symbol",
        "# coef[0] (outermost pair) to coef[24] (centre), s1.15 as 16-bit hex",
    ]
    lines += [f"{int(v) & 0xFFFF:04x}" for v in q[: MFILT_TAPS // 2 + 1]]
    path.write_text("\n".join(lines) + "\n")


def read_farrow():
    text = (ROOT / "rtl" / "rdm_interp_coef_pkg.sv").read_text()
    body = text[text.index("FARROW_COEF["):]
    body = body[body.index("'{"): body.index("};")]
    values = [int(v) for v in re.findall(r"-?\d+", body)]
    return np.array(values).reshape(4, FARROW_TAPS)


def farrow_response(coef, freq, mu):
    offsets = np.arange(FARROW_TAPS) - FARROW_PRE
    taps = sum(np.outer(mu**b, coef[b]) for b in range(4))
    return taps @ np.exp(-2j * np.pi * np.outer(offsets, freq))


def farrow_check(coef, sps, rolloff):
    """Relative interpolation error on a raised-cosine spectrum, in dB."""
    freq = np.linspace(-0.5, 0.5, 801)
    f = np.abs(freq)
    f1, f2 = (1 - rolloff) / (2 * sps), (1 + rolloff) / (2 * sps)
    amp = np.where(f <= f1, 1.0, np.where(f >= f2, 0.0,
                                          0.5 * (1 + np.cos(np.pi * sps / rolloff * (f - f1)))))
    psd = amp**2
    mu = np.arange(0, 65536, 257) / 65536
    resp = farrow_response(coef, freq, mu)
    ideal = np.exp(-2j * np.pi * np.outer(mu, freq))
    err = np.abs(resp - ideal) ** 2
    return 10 * np.log10(np.sum(err * psd) / (len(mu) * np.sum(psd)))


def lagrange_table():
    """Cubic Lagrange on taps -1 to 2, as a Farrow table in the same layout."""
    coef = np.zeros((4, FARROW_TAPS))
    # weights as polynomials in mu for samples m-1, m, m+1, m+2
    polys = [
        np.poly1d([-1 / 6, 1 / 2, -1 / 3, 0]),
        np.poly1d([1 / 2, -1, -1 / 2, 1]),
        np.poly1d([-1 / 2, 1 / 2, 1, 0]),
        np.poly1d([1 / 6, 0, -1 / 6, 0]),
    ]
    for i, p in enumerate(polys):
        c = p.coefficients[::-1]
        for b in range(len(c)):
            coef[b, FARROW_PRE - 1 + i] = c[b]
    return coef


def halfband_design():
    """Kaiser halfband, 60 dB of alias rejection over the band the later stages keep.

    With at least 2.4 samples per symbol after the stage, the kept band ends at
    (1 + 0.35) / (2 * 2.4) of the output rate, so 0.141 of the input rate, and
    the aliases that fold onto it start at 0.359."""
    edge = 1.35 / (2 * 2.4) / 2
    for taps in range(7, 63, 4):
        h = signal.firwin(taps, 0.5, window=("kaiser", 5.65))
        w, resp = signal.freqz(h, worN=8192, fs=1.0)
        stop_db = 20 * np.log10(np.max(np.abs(resp[w >= 0.5 - edge])))
        if stop_db <= -60:
            break
    centre = taps // 2
    odd_zero = np.max(np.abs(h[centre % 2::2][np.arange(centre % 2, taps, 2) != centre]))
    if odd_zero > 1e-12:
        sys.exit("halfband taps at even offsets are not zero")
    return h, stop_db


def qpsk_ber(esn0_db):
    return 0.5 * special.erfc(np.sqrt(10 ** (np.asarray(esn0_db) / 10)) / np.sqrt(2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--write", action="store_true", help="rewrite the coefficient files")
    args = parser.parse_args()
    failures = 0

    sps = MFILT_SPS
    for rolloff in MFILT_ROLLOFFS:
        h, q = mfilt_design(rolloff, sps)
        stop_db, isi_db, loss_db = mfilt_check(q, rolloff, sps)
        name = f"mfilt_rrc_r{int(round(rolloff * 100)):02d}_sps{str(sps).replace('.', 'p')}.txt"
        path = CASES / name
        print(f"matched filter r {rolloff:.2f} sps {sps}: cascade isi {isi_db:.1f} dB, "
              f"noise loss {loss_db:.3f} dB, stopband {stop_db:.1f} dB, centre {q[24]}")
        if isi_db > -(MER_TARGET_DB + ISI_MARGIN_DB):
            print(f"  cascade isi leaves less than {ISI_MARGIN_DB} dB below the mer target")
            failures += 1
        if args.write:
            write_mfilt(path, q, rolloff, sps)
        data = [ln for ln in path.read_text().splitlines() if not ln.startswith("#")] \
            if path.exists() else []
        if [int(v, 16) for v in data] != [int(v) & 0xFFFF for v in q[:25]]:
            print(f"  {name} differs from the design, run with --write")
            failures += 1

    failures += coef_width_check(read_coef_widths())

    rtl = read_farrow()
    ref = lagrange_table()
    for sps in (2.4, 3.3, 4.8):
        for rolloff in (0.05, 0.35):
            e_rtl = farrow_check(rtl / 2**FARROW_FRAC, sps, rolloff)
            e_ref = farrow_check(ref, sps, rolloff)
            print(f"farrow sps {sps} r {rolloff}: table {e_rtl:.1f} dB, "
                  f"cubic lagrange {e_ref:.1f} dB")
            # the fitted table must do at least as well as plain cubic lagrange
            if e_rtl > e_ref:
                failures += 1
    if rtl[0, FARROW_PRE] != 2**FARROW_FRAC or np.count_nonzero(rtl[0]) != 1:
        print("farrow branch 0 is not the base sample")
        failures += 1
    dc = rtl.sum(axis=1) / 2**FARROW_FRAC
    if abs(dc[0] - 1) > 1e-9 or np.max(np.abs(dc[1:])) > 2e-3:
        print(f"farrow dc gain depends on mu: branch sums {dc}")
        failures += 1

    h, stop_db = halfband_design()
    print(f"halfband prototype: {len(h)} taps, stopband {stop_db:.1f} dB (no RTL table yet)")
    if stop_db > -60:
        failures += 1

    for db in range(1, 9):
        print(f"qpsk es/n0 {db} dB: ber {qpsk_ber(db):.4e}")

    print("filter checks failed" if failures else "filter checks passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
