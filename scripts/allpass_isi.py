#!/usr/bin/env python3
"""Print the MER that a first-order all-pass channel leaves after the matched filters.

The pulse is the raised-cosine response (roll-off 0.10, 2.4 samples per symbol) times
H(z) = (c + z^-1) / (1 + c z^-1) at the converter rate, sampled where the mean Gardner
error is zero and at the best instant. usage: allpass_isi.py C [C ...]
"""

import numpy as np
from scipy import optimize

rolloff, sps = 0.10, 2.4
nf = 1 << 13

def rc_spectrum(f):
    # raised cosine, f in symbol-rate units
    a = rolloff
    f = np.abs(f)
    h = np.zeros_like(f)
    h[f <= (1 - a) / 2] = 1.0
    band = (f > (1 - a) / 2) & (f <= (1 + a) / 2)
    h[band] = 0.5 * (1 + np.cos(np.pi / a * (f[band] - (1 - a) / 2)))
    return h

f = (np.arange(nf) - nf / 2) / nf * 2.0  # -1 .. 1 symbol rates
df = f[1] - f[0]

def response(c, t):
    # end-to-end pulse at times t (symbols): RC times first-order all-pass at the converter rate
    w = 2 * np.pi * f / sps
    z1 = np.exp(-1j * w)
    h = (c + z1) / (1 + c * z1)
    s = rc_spectrum(f) * h
    t = np.atleast_1d(t)
    return (np.exp(2j * np.pi * np.outer(t, f)) @ s) * df

def mer_db(c, tau):
    k = np.arange(-40, 41)
    g = response(c, k + tau)
    main = g[40]
    isi = np.sum(np.abs(g) ** 2) - np.abs(main) ** 2
    return 10 * np.log10(np.abs(main) ** 2 / isi)

def gardner_tau(c):
    # zero of the Gardner detector's mean for random symbols, times in symbols
    k = np.arange(-40, 41)
    def ted(tau):
        on0 = response(c, k + tau)
        on1 = response(c, k + tau - 1)
        mid = response(c, k + tau - 0.5)
        return np.real(np.sum(mid * np.conj(on0 - on1)))
    d0 = (1 - c) / (1 + c) / sps
    return optimize.brentq(ted, d0 - 0.3, d0 + 0.3)

def best_tau(c):
    r = optimize.minimize_scalar(lambda t: -mer_db(c, t), bounds=((1 - c) / (1 + c) / sps - 0.3, (1 - c) / (1 + c) / sps + 0.3), method="bounded")
    return r.x

if __name__ == "__main__":
    import sys
    for c in [float(x) for x in sys.argv[1:]]:
        tg = gardner_tau(c)
        tb = best_tau(c)
        d0 = (1 - c) / (1 + c) / sps
        print(f"a {c:+.3f}: delay at DC {d0:.4f} T, gardner tau {tg:.4f} T mer {mer_db(c, tg):.2f} dB, best tau {tb:.4f} T mer {mer_db(c, tb):.2f} dB")
