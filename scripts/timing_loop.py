#!/usr/bin/env python3
"""Timing-loop analysis figures quoted in the detector chapter (NumPy only).

The loop is modelled per clock with one vector per clock. The default is the
2.4 Gbaud gateway (L = 16, sps 2.4); "timing_loop.py 4 2.4" gives the telemetry build.
"timing_loop.py table" prints the self-noise analysis and the B_L*T to program for each
modulation and roll-off (about four minutes).
"""
import sys

import numpy as np

TABLE = len(sys.argv) > 1 and sys.argv[1] == "table"
LANES = int(sys.argv[1]) if len(sys.argv) > 1 and not TABLE else 16
SPS = float(sys.argv[2]) if len(sys.argv) > 2 else 2.4
INTERP_LAT = 10
TED_STAGES = 9       # rdm_ted i_valid to o_corr
STEP_STAGES = 2      # rdm_ictl clamp and multiples
D_T = 1 + INTERP_LAT + TED_STAGES + STEP_STAGES
INNER = 2            # o_corr -> W -> o_corr
WIN = D_T - INNER
ZETA = 2.0
BL_CORR = 5.5
AVG_SHIFT = 10
SMOOTH = 32 // LANES  # vectors in the proportional moving sum
MER_TARGET = 38.0    # dB, noiseless, 32APSK
MER_ALLOWANCE = 7.0  # dB between the target and the MER of the self-noise jitter alone


def rc(t, beta):
    t = np.asarray(t, float)
    den = 1 - (2 * beta * t) ** 2
    safe = np.abs(den) > 1e-9
    return np.where(safe, np.sinc(t) * np.cos(np.pi * beta * t) / np.where(safe, den, 1),
                    np.pi / 4 * np.sinc(1 / (2 * beta)))


def gardner_kappa(beta):
    """Slope per T of the mean Gardner error for unit-energy i.i.d. symbols."""
    m = np.arange(-400, 401)

    def mean_e(tau):
        return np.sum(rc(-0.5 + tau - m, beta) * (rc(-1 + tau - m, beta) - rc(tau - m, beta)))
    return -(mean_e(1e-4) - mean_e(-1e-4)) / 2e-4


def gardner_mid_slope(beta):
    """Slope per T of the mean Gardner error when only the mid-symbol instant moves."""
    m = np.arange(-400, 401)

    def mean_e(delta):
        return np.sum(rc(-0.5 + delta - m, beta) * (rc(-1 - m, beta) - rc(-m, beta)))
    return -(mean_e(1e-4) - mean_e(-1e-4)) / 2e-4


def constellation(name):
    """Unit-energy points at the reset ring ratios of the demapper (0x2900, 0x4500)."""
    quad = np.pi / 4 + np.pi / 2 * np.arange(4)
    if name == "QPSK":
        return np.exp(1j * quad)
    if name == "8PSK":
        return np.exp(1j * np.pi / 4 * np.arange(8))
    g1, g2 = 0x2900 / 4096, 0x4500 / 4096
    rings = [(1.0, quad), (g1, np.pi / 12 + np.pi / 6 * np.arange(12))]
    if name == "32APSK":
        rings.append((g2, np.pi / 8 * np.arange(16)))
    pts = np.concatenate([r * np.exp(1j * ph) for r, ph in rings])
    return pts / np.sqrt(np.mean(np.abs(pts) ** 2))


def gardner_self_noise(beta, name, symbols=1 << 21, span=60, seed=1):
    """Per-symbol Gardner error at zero timing error without noise: variance and
    two-sided spectral density at zero frequency (sum of its autocorrelation), the
    latter from the variance of block sums of 1,024 errors."""
    rng = np.random.default_rng(seed)
    pts = constellation(name)
    a = pts[rng.integers(0, len(pts), symbols)]
    taps = rc(np.arange(-span, span + 1) - 0.5, beta)
    mid = np.convolve(a, taps)
    k = np.arange(span + 1, symbols - span)
    err = np.real(np.conj(mid[k + span]) * (a[k - 1] - a[k]))
    blocks = len(err) // 1024
    sums = err[:blocks * 1024].reshape(blocks, 1024).sum(axis=1)
    return np.var(err), np.var(sums) / 1024


def timing_isi(beta):
    """Error power per unit timing error squared (in T) for unit-energy symbols."""
    m = np.arange(-400, 401)
    m = m[m != 0]
    h = 1e-5
    return np.sum(((rc(m + h, beta) - rc(m - h, beta)) / (2 * h)) ** 2)


def pi_gains(blt, syms):
    b = blt * syms / (1 + BL_CORR * blt * syms)
    theta = b / (ZETA + 1 / (4 * ZETA))
    den = 1 + 2 * ZETA * theta + theta ** 2
    return 4 * ZETA * theta / den, 4 * theta ** 2 / den


def open_loop(w, gp, gi, ratio, n_inst):
    """Loop gain with the true detector gain 'ratio' times the programmed one."""
    z1 = np.exp(-1j * w)
    kp, ki = gp / n_inst, gi / n_inst
    # the detector sees a vector half a vector after the step that placed it
    plant = n_inst * z1 ** (STEP_STAGES + 1) * (z1 / (1 - z1) + 0.5)
    smooth = (1 - z1 ** SMOOTH) / (SMOOTH * (1 - z1))
    ctrl = (kp * smooth + ki / (1 - z1)) * z1 ** (INTERP_LAT + TED_STAGES)
    inner = 1 + kp * n_inst * z1 ** INNER * (1 - z1 ** WIN) / (1 - z1)
    return ratio * plant * ctrl / inner


def char_poly(gp, gi, ratio, n_inst):
    """Closed-loop characteristic polynomial in x = 1/z, ascending powers."""
    P = np.polynomial.polynomial
    kp, ki = gp / n_inst, gi / n_inst
    one_x = np.array([1.0, -1.0])
    inner = P.polyadd([1.0], kp * n_inst * P.polymul(np.r_[np.zeros(INNER), 1.0], np.ones(WIN)))
    lhs = P.polymul(P.polymul(one_x, one_x), inner)
    # plant n x^3 (x / (1 - x) + 1/2) = n x^3 (1 + x) / (2 (1 - x))
    # (kp * moving average) (1 - x) + ki = kp / SMOOTH (1 - x^SMOOTH) + ki
    filt = np.zeros(SMOOTH + 1)
    filt[0] = ki + kp / SMOOTH
    filt[SMOOTH] = -kp / SMOOTH
    rhs = ratio * n_inst * 0.5 * P.polymul(np.r_[np.zeros(D_T - 1), 1.0, 1.0], filt)
    return P.polyadd(lhs, rhs)


def dominant_pole(gp, gi, ratio, n_inst):
    """Largest pole radius and the damping of the slowest oscillatory pole pair."""
    z = 1 / np.polynomial.polynomial.polyroots(char_poly(gp, gi, ratio, n_inst))
    osc = z[np.abs(np.angle(z)) > 1e-6]
    s = np.log(osc[np.argmax(np.abs(osc))])
    return np.max(np.abs(z)), -s.real / np.abs(s)


def margins(gp, gi, ratio, n_inst):
    w = np.linspace(1e-5, np.pi, 200000)
    lg = open_loop(w, gp, gi, ratio, n_inst)
    mag = np.abs(lg)
    cross = np.where(np.diff(np.sign(mag - 1.0)) != 0)[0]
    pm = min(180.0 - abs(np.degrees(np.angle(lg[i]))) for i in cross)
    return pm


def noise_bw(gp, gi, ratio, n_inst, syms):
    w = np.linspace(1e-6, np.pi, 400000)
    lg = open_loop(w, gp, gi, ratio, n_inst)
    h = lg / (1 + lg)
    return np.trapezoid(np.abs(h) ** 2, w) / (2 * np.pi) / syms


def min_distance(pts):
    d = np.abs(pts[:, None] - pts[None, :])
    return np.min(d[d > 1e-9])


def self_noise_table():
    """Jitter of the detector's self-noise and the B_L*T to program for each modulation
    and roll-off. A loop of noise bandwidth B_L passes 2 B_L T S(0) / kappa^2 of the
    self-noise as timing jitter, and a timing error x (in T) costs x^2 timing_isi of MER.
    The MER that the jitter alone must leave is the 32APSK target plus MER_ALLOWANCE, less
    the advantage of the modulation's minimum distance over 32APSK. The B_L*T is the largest
    of 1, 2 and 5 times a power of ten, at most 1e-3, that meets it."""
    series = [1e-4, 2e-4, 5e-4, 1e-3]
    ref = min_distance(constellation("32APSK")) ** 2
    names = ("QPSK", "8PSK", "16APSK", "32APSK")
    need = {n: MER_TARGET + MER_ALLOWANCE - 10 * np.log10(min_distance(constellation(n)) ** 2 / ref)
            for n in names}
    print("MER of the self-noise jitter alone at B_L*T 1e-3, and the B_L*T to program")
    print("required: " + ", ".join(f"{n} {need[n]:.1f} dB" for n in names))
    for beta in (0.05, 0.06, 0.07, 0.08, 0.09, 0.10, 0.11, 0.12, 0.15, 0.20, 0.35):
        kappa = gardner_kappa(beta)
        isi = timing_isi(beta)
        cells = []
        for name in names:
            _, s0 = gardner_self_noise(beta, name, symbols=1 << 22, span=100)
            var_1e3 = 2 * 1e-3 * s0 / kappa ** 2
            mer_1e3 = -10 * np.log10(var_1e3 * isi)
            blt = max([b for b in series if mer_1e3 + 10 * np.log10(1e-3 / b) >= need[name]],
                      default=series[0])
            cells.append(f"{name} {100 * np.sqrt(var_1e3):.3f}% {mer_1e3:.1f} dB {blt:g}")
        print(f"  roll-off {beta:.2f} kappa {kappa:.3f}: " + ", ".join(cells))


def main():
    syms = LANES / SPS
    n_inst = 2 * syms
    print(f"D_T {D_T} clocks ({D_T * syms:.0f} symbols), window {WIN} clocks, "
          f"inner recursion {INNER} clocks ({INNER * syms:.1f} symbols) plus the per-vector hold")
    for beta in (0.05, 0.10, 0.20, 0.35):
        print(f"kappa(roll-off {beta:.2f}) = {gardner_kappa(beta):.3f}, "
              f"mid-symbol instant alone {gardner_mid_slope(beta):.3f}")
    for blt in (1e-2, 1e-3, 1e-4):
        gp, gi = pi_gains(blt, syms)
        print(f"B_L*T {blt:g}: zeta {ZETA}, g_p {gp:.4g}, g_i {gi:.4g}")
        for ratio, name in ((1.0, "K exact"), (1 / 1.25, "K 25% high"), (1 / 0.75, "K 25% low"),
                            (1 / 1.11, "K 11% high"), (1 / 0.89, "K 11% low")):
            mag, damp = dominant_pole(gp, gi, ratio, n_inst)
            pm = margins(gp, gi, ratio, n_inst)
            bl = noise_bw(gp, gi, ratio, n_inst, syms)
            print(f"  {name:11s}: largest pole radius {mag:.4f}, damping of the slowest complex pair {damp:.2f}, "
                  f"phase margin {pm:.0f} deg, B_L*T {bl:.4g} ({100 * (bl / blt - 1):+.0f}%)")
    # static error: the integrator takes the raw detector average, so only the
    # rounding of e remains; one LSB of e in units of T at Es = 2^24
    es = 2.0 ** 24
    k_per_t = gardner_kappa(0.2) * es / 2 ** AVG_SHIFT
    print(f"200 ppm at {LANES * 360e6 / SPS / 1e9:.2f} Gbaud: integrator holds {200e-6 * SPS / 2:.3e} samples per step, "
          f"static error 0 in the linear model; one LSB of e is {100 / k_per_t:.4f}% of T "
          f"(roll-off 0.2, Es 2^24)")


if __name__ == "__main__":
    if TABLE:
        self_noise_table()
    else:
        main()
