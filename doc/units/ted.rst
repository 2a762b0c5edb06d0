Timing detector and loop filter (rdm_ted)
=========================================

``rdm_ted`` closes the timing loop. It forms the Gardner error of every symbol
completed in a vector, sums the errors of the vector or averages them (the
detector form), and runs a PI loop filter whose proportional path is delay-compensated (a Smith predictor) with
the window sum W from ``rdm_ictl``. Its output ``o_corr`` is the loop
correction c that the controller adds to the programmed step. A timing lock
detector runs beside the loop.

Ports
-----

=================  =========  ==================================================
Port               Direction  Use
=================  =========  ==================================================
``i_cfg``          in         ``ted_cfg_t``, gains, compensator, hold, clear,
                              lock detector settings
``i_hold``         in         integrator hold from ``rdm_commit``, or from a fade
                              or a loud level at ``rdm_mfilt`` (level)
``i_dropout``      in         ``dropout_t`` from ``rdm_dropout``
``i_valid``        in         interpolants of one vector are on the inputs
``i_count``        in         number of interpolants, 0 to ``LANES``
``i_parity``       in         kind of interpolant 0 (0 on-time, 1 mid-symbol)
``i_pts[j]``       in         interpolant ``j`` for ``j`` < ``i_count``, time
                              order, 16-bit signed I and Q
``i_wsum``         in         window sum W from ``rdm_ictl``
``o_corr``         out        loop correction c, s2.32 samples per step
``o_stat``         out        ``lock``, ``integ``, ``lock_metric``
``o_evt``          out        ``int_sat``, ``lock_gain``, ``lock_loss`` pulses
=================  =========  ==================================================

Inputs on lanes ``j >= i_count`` are ignored, and so are all inputs while
``i_valid`` is low. The notation is that of the controller chapter. ``sat_N``
clamps to the N-bit signed range, and a value changed by it is saturated.

Symbol errors
-------------

Interpolant ``j`` of a vector is on-time if ``j + i_parity`` is even and
mid-symbol otherwise. The unit carries across vectors the last on-time
interpolant ``O``, the last mid-symbol interpolant ``M`` and a flag ``F`` that
is set once an on-time interpolant has been seen. For every on-time
interpolant ``j`` below ``i_count``, with

- ``y = i_pts[j]``,
- ``m = i_pts[j - 1]`` if ``j >= 1``, else ``M``,
- ``p = i_pts[j - 2]`` if ``j >= 2``, else ``O``,

the symbol error is

``err = m.re * (p.re - y.re) + m.im * (p.im - y.im)``,

exact and signed (34 bits). It is taken if ``j >= 2`` or ``F`` = 1. Because
on-time and mid-symbol interpolants alternate, ``m`` is the mid-symbol point
between ``p`` and ``y`` whatever the vector boundaries, and every on-time
interpolant after the first one since reset completes exactly one error. At the
end of the vector ``O``, ``M`` and ``F`` take the last on-time and last
mid-symbol interpolants of the vector, where it has them. A vector with
``i_count`` = 0 changes nothing. ``F`` is cleared by reset and in every cycle
with ``i_dropout.active`` high, so no error spans a dropout, and not by
``clear``.

Vector error
------------

With ``n`` the number of errors taken in the vector (0 to ``LANES`` / 2) and
``S`` their exact sum, the vector error is

``e = floor((S r + 2^21) / 2^22)``,

where ``r`` depends on the ``average`` bit, read in cycle t + 3 for a vector
presented in cycle t:

- average form (``average`` = 1, the reset value):
  ``r = floor((k R(N) + 8) / 16)``, so ``e`` is ``S`` divided by the mean
  count ``N / k`` of the window of the proportional moving sum,
- sum form (``average`` = 0): ``r = 2^12``, so ``e = floor((S + 2^9) / 2^10)``.

The count history holds the ``n`` of up to ``M - 1`` earlier vectors with
``n`` > 0, where ``M`` is the length of the moving sum (Loop filter). ``N`` is
``n`` plus the counts in the history and ``k`` is one plus the number of
counts in it, so ``N`` is the number of errors in the last ``k`` vectors and
is at most 16 in both builds. ``R(N) = round(2^16 / N)`` is taken from a
table (65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282, 6554,
5958, 5461, 5041, 4681, 4369 and 4096 for ``N`` = 1 to 16), and ``r`` is at
most 2^12. A vector presented in cycle t with ``n`` > 0 enters the count
history at edge t + 4, after its own ``N`` and ``k`` are formed, and pushes
out the oldest count once ``M - 1`` are held. The count history is emptied by
reset, by ``clear`` and in every cycle with ``i_dropout.active`` high, at the
next edge and ahead of an entry at that edge. It is filled in both forms and
while the loop holds.

Both forms round half up, so neither carries a rounding bias into the
integrator. ``e`` is signed, with ``|e|`` at most ``(LANES / 2) * 2^22``, and
never saturates. A vector with ``n`` = 0 produces no update, and the loop
filter keeps its state.

The Gardner error falls as the instants move late, so with timing error
``x`` in samples (positive late) the mean of ``e`` is ``-n K x`` near lock in
the sum form and ``-(n k / N) K x`` in the average form. Over many vectors the
sum form's gain per vector is ``v K``, where ``v`` is the number of symbols
per vector, and the average form's is ``q K``, where ``q`` is the share of
vectors that complete at least one symbol. Every vector completes one when
``LANES`` >= sps, and no vector completes two when ``LANES`` < sps, so
``q = min(1, v)``. The count varies from vector to vector in a pattern set by
the step, and the mean of ``n k / N`` over that pattern is not exactly one,
but it is within 0.7% of one at every sps from 2.4 to 4.8 in both builds,
and that difference is neglected. The two forms
therefore need gain registers that differ by the factor ``v / q``
(Programming), which is 1 in the telemetry build above sps 4, where both
forms give the same ``e``.

Loop filter
-----------

The proportional value ``P`` and the integrator ``I`` are signed 50-bit values
in units of 2^-48 samples per step. The proportional path takes the moving sum
``E`` of the vector errors of the last ``M`` vectors that produced an update,
this one included, where ``M = 32 / LANES`` (2 in the gateway build, 8 in the
telemetry build, so the sum spans 32 samples), and divides it by ``M`` with
the exponent shift. Vectors with ``n`` = 0 do not enter the sum. The history
behind ``E`` is cleared (to zeros) by reset, by ``clear`` and in every cycle
with ``i_dropout.active`` high, and it is filled while ``hold`` is set. A
vector presented in cycle t forms its ``E`` at edge t + 5 from the history as
it stood before that edge and then enters the history, unless a clear or
dropout in cycle t + 4 empties it at the same edge. For each update with
vector error ``e``:

- ``a = sat_50(floor(E * kp_mant * 2^32 / 2^(kp_exp + log2 M)))``,
- ``b = sat_50(floor(e * ki_mant * 2^32 / 2^ki_exp))``,
- ``P = a``, ``I = sat_50(I + b)``.

``kp_mant`` and ``ki_mant`` are unsigned 16-bit and the exponents 0 to 63.
The hold condition is ``hold`` = 1, ``i_hold`` = 1 or ``i_dropout.active`` = 1.
While it holds, an update leaves ``I`` unchanged and sets ``P`` to 0, and
``i_dropout.start`` sets ``P`` to 0 in the same way without an update, so the
correction during a dropout is the integrator alone. While ``clear`` is 1,
``I`` and ``P`` are 0, whatever the hold condition is.

The correction is computed in every clock from the values of the previous
cycle:

``c = sat_34(floor((P + I) / 2^16) - D(W))``, with
``D(W) = sum over d of sign_d * floor(W / 2^shift_d)``

over the non-zero digits of ``comp_sd``. ``comp_sd`` holds three signed
digits: bits 4:0, 9:5 and 14:10 each hold a sign in the top bit (1 is
negative) and a shift in the low four bits, a shift of 0 makes the digit zero,
and bit 15 must be 0. The digits give the gain product ``G = Kp K`` as a sum of
signed powers of two from 2^-1 to 2^-15. The recursion from ``o_corr``
through the controller's W back to ``o_corr`` therefore uses only adds and
closes in two clocks.

``o_evt.int_sat`` is 1 for one clock, in the cycle in which the saturated
value first appears, when the integrator sum, ``a`` or ``b`` saturated in an
update or the correction ``c`` saturated. For the integrator sum, ``a`` and
``b`` this is the clock after the edge that writes ``P`` and ``I`` (t + 8 for
a vector presented in cycle t), with the hold condition and ``clear`` of the
cycle before that edge (t + 7). A held or cleared update counts no saturation
of them. Each such clock counts as one
saturation. ``o_stat.integ`` is
``floor(I / 2^16)`` (s2.32). Because the compensator feeds back the whole
correction, the integrator holds ``c (1 + G n WIN)`` in steady state rather than
c, where n is the instants per vector.

Lock detector
-------------

For each valid vector the unit sums the energies ``y.re^2 + y.im^2`` of the
on-time interpolants below ``i_count`` into ``E_on`` and those of the
mid-symbol interpolants into ``E_mid``. Over a window of 2 to the power
``lock_win`` valid vectors it accumulates ``D = sum(E_on - E_mid)`` and
``S = sum(E_on + E_mid)`` exactly. At the end of the window it finds the least shift ``h`` >= 0 with
``floor(S / 2^h) < 2^15`` and forms ``S' = floor(S / 2^h)`` and
``D' = floor(D / 2^h)``. ``o_stat.lock_metric`` becomes ``D'``, which is
``(E_on - E_mid) / (E_on + E_mid)`` times ``S'``, a scale between 2^14 and
2^15 unless the window's energy is below 2^14.
Then, with ``lock_on`` and ``lock_off`` unsigned ratios in units of 2^-16:

- if ``lock`` = 0 and ``D' * 2^16 >= lock_on * S'``, ``lock`` becomes 1 and
  ``lock_gain`` pulses,
- if ``lock`` = 1 and ``D' * 2^16 < lock_off * S'``, ``lock`` becomes 0 and
  ``lock_loss`` pulses.

``lock_off`` must not exceed ``lock_on``. The window counter counts valid
vectors, and a change of ``lock_win`` takes effect when the count next reaches
the new length. At correct timing the energy ratio is close to roll-off / 8
for a raised-cosine signal and falls as the timing error grows or the noise
rises, so ``lock_on`` = 2^16 roll-off / 16 and ``lock_off`` = 2^16 roll-off / 32
are reasonable settings.

Pipeline and reset
------------------

=====================================  ============  ===========================
Stage (edge after ``i_valid``)         Clock         Work
=====================================  ============  ===========================
operands, carried state                1             differences ``p - y``
products                               2             two 16x17 multiplies each
partial sums                           3             groups of four lanes
vector sum and ``n``                   4             up to four partial sums, ``r``
                                                     from ``N`` and ``k``
vector error                           5             ``e`` from ``S r``, ``E``
gain mantissas                         6             ``e * kp_mant``, ``e * ki_mant``
exponent shifts                        7             ``a``, ``b``
integrator                             8             ``P``, ``I``
correction                             9             ``o_corr``
=====================================  ============  ===========================

A vector presented on ``i_valid`` in cycle t updates ``P`` and ``I`` at edge
t + 8 and first reaches ``o_corr`` in cycle t + 9. With the controller's three
clocks from ``i_corr`` to its placement register, ``TED_LAT`` is 11 and
``LOOP_DELAY`` (D_T) is 1 + 10 + 11 = 22 clocks. When the last vector of a lock
window is presented in cycle t, ``lock_metric`` changes in cycle t + 8 and
``lock`` with its event in cycle t + 10. The lock detector is not part of the
loop.

All loop state is reset: ``F``, ``P``, ``I``, the history of ``E``, the
count history, ``o_corr``, the stage valid bits,
the lock detector's counters and sums, ``lock``, ``lock_metric`` and the
events are 0 after reset. The carried interpolants and the pipeline data are
not reset.

Programming
-----------

Software derives the registers from the loop noise bandwidth ``BLT`` (B_L
times T, 1e-4 to 1e-2), the step H, the lanes L, the roll-off and the detector
gain K. Unless an application has its own reason for another value, ``BLT`` is
taken from the table under Loop bandwidth for the modulation and roll-off.

1. ``sps = 2 H``, the samples per symbol after decimation, symbols per vector
   ``v = L / sps``, instants per vector ``n = 2 v``.
2. ``K`` is the detector gain of one symbol in units of ``e`` per sample of
   timing error,
   ``K = kappa * Es / (2^10 * sps)``, where ``Es`` is the mean on-time energy
   ``y.re^2 + y.im^2`` at the interpolator output and ``kappa`` is the slope
   of the Gardner S-curve per symbol period for unit ``Es`` with a
   raised-cosine pulse of the run's roll-off. It is 0.157, 0.314, 0.624 and
   1.078 at roll-off 0.05, 0.10, 0.20 and 0.35 (``scripts/timing_loop.py``)
   and is taken linearly between them, which is within 0.3% of the computed
   slope. A slope of another roll-off scales the loop gain by the ratio of the
   two slopes, so the slope of 0.20 at roll-off 0.10 halves the bandwidth.
3. With damping ``zeta`` = 2, ``b = BLT * v / (1 + 5.5 BLT v)`` and
   ``theta = b / (zeta + 1 / (4 zeta))``,
   ``g_p = 4 zeta theta / (1 + 2 zeta theta + theta^2)`` and
   ``g_i = 4 theta^2 / (1 + 2 zeta theta + theta^2)``. The factor
   ``1 + 5.5 BLT v`` corrects for the residual delay of the compensated loop.
4. ``kp = g_p * 2^16 / (K n v)`` in the sum form and
   ``kp = g_p * 2^16 / (K n q)`` in the average form, with ``q = min(1, v)``
   (Vector error). ``kp_exp`` is the least
   exponent >= 0 with ``kp * 2^kp_exp >= 2^15`` and
   ``kp_mant = round(kp * 2^kp_exp)``, clipped to 65535. ``ki_mant`` and
   ``ki_exp`` follow from ``g_i`` the same way.
5. ``G = kp_mant * 2^(-16 - kp_exp) * K * v`` in the sum form and
   ``G = kp_mant * 2^(-16 - kp_exp) * K * q`` in the average form, the same
   product in both, and ``comp_sd`` holds the three signed powers of two
   nearest to G, taken greedily from the remainder.

The top-level testbench derives the registers in this way for every run and
for every segment of the random test, from the roll-off and the samples per
symbol after decimation of that run, and it programs the bandwidth of the
table unless the run sets ``+bnt``.

Loop bandwidth
~~~~~~~~~~~~~~

Without noise the timing jitter is the Gardner self-noise that the loop
passes. The error of one symbol at zero timing error has a spectral density
``S(0)`` at zero frequency that is not zero, so a loop of noise bandwidth B_L
leaves a jitter variance of ``2 BLT S(0) / kappa^2`` in T^2. A timing error
``x`` (in T) costs ``x^2 sum_k p'(k)^2`` of MER, where ``p`` is the
raised-cosine pulse. ``S(0)`` grows with the constellation's fourth moment and
``kappa`` falls in proportion to the roll-off, so the jitter grows fast as the
roll-off falls. ``scripts/timing_loop.py table`` computes ``S(0)`` from 2^22
symbols of each constellation at the reset ring ratios and prints the MER that
the jitter alone leaves at 1e-3.

The bandwidth to program is the largest of 1, 2 and 5 times a power of ten, at
most 1e-3, at which that MER is at least 45 dB for 32APSK, which is the noiseless
target of 38 dB with 7 dB left for the rest of the chain. The other modulations
need less by the ratio of their minimum distance to that of 32APSK, 41.4 dB for
16APSK, 39.0 dB for 8PSK and 33.7 dB for QPSK. The 1e-3 ceiling is the
bandwidth of the timing targets, at which a rate step committed in lock is
absorbed fast enough. The random segment of ``ctrl_random_bit_error_30m7``
(telemetry, 8PSK, roll-off 0.07, 20 dB) passes at 1e-3 and has a bit error after
its step commit at 5e-4 (``+bnt=5e-4``, run by hand). A roll-off between two
rows takes the row below it, and every roll-off from 0.12 up takes 1e-3.

========  =====================================  =========================
Roll-off  MER of the self-noise at 1e-3 (dB),    B_L*T to program,
          QPSK, 8PSK, 16APSK, 32APSK             QPSK, 8PSK, 16APSK, 32APSK
========  =====================================  =========================
0.05      37.2, 37.3, 36.5, 35.9                 1e-3, 5e-4, 2e-4, 1e-4
0.06      39.3, 39.3, 38.5, 37.9                 1e-3, 1e-3, 5e-4, 1e-4
0.07      41.1, 41.1, 40.2, 39.6                 1e-3, 1e-3, 5e-4, 2e-4
0.08      42.7, 42.7, 41.7, 41.1                 1e-3, 1e-3, 1e-3, 2e-4
0.09      44.1, 44.1, 43.1, 42.4                 1e-3, 1e-3, 1e-3, 5e-4
0.10      45.4, 45.4, 44.3, 43.6                 1e-3, 1e-3, 1e-3, 5e-4
0.11      46.6, 46.6, 45.4, 44.7                 1e-3, 1e-3, 1e-3, 5e-4
0.12      47.7, 47.7, 46.5, 45.7                 1e-3
0.20      54.7, 54.7, 52.9, 51.8                 1e-3
0.35      64.4, 64.5, 60.8, 59.3                 1e-3
========  =====================================  =========================

The rms jitter behind the MER at 1e-3 is 0.32% of T for QPSK and 0.40% of T
for 32APSK at roll-off 0.10, and 0.12% and 0.17% of T at 0.20. The top-level
runs print the jitter over their MER window. In the gateway build ``eq_mer``
(32APSK, roll-off 0.10, 200 ppm) measures 0.31% of T at the table's 5e-4
against 0.28% from the analysis, and 0.56% of T at 1e-3 (``+bnt=1e-3``, run by
hand) against 0.40%, so the analysis underestimates the jitter at 1e-3 by
about 40%. A noiseless QPSK ``mer`` run at roll-off 0.20 (run by hand)
measures 0.15% of T in the gateway against 0.12%. The 7 dB allowance is meant
to cover this excess and the rest of the chain, whose noiseless MER is about
43 dB in ``eq_mer``. It is checked at roll-off 0.10 by ``eq_mer`` and the
``impair_*`` runs, of which ``telemetry/impair_all_neg`` (8PSK at 1e-3, the
all-pass at -0.05, beyond its limit) misses 38 dB with 36.12 dB, and at 0.05 by
``mer_r05_table``, whose QPSK loop at 1e-3
leaves 33.69 dB (gateway), enough for the QPSK need and below the testbench's
bound of 38 dB. The other rows are exercised only by the random test, which
checks the frames and not the MER.

Loop analysis
-------------

The loop is analysed per clock with one vector per clock, which is the 2.4
Gbaud gateway case (L = 16, sps 2.4, 6.67 symbols and 13.3 instants per
clock). A correction reaches the placement 3 clocks after it leaves the
detector, the interpolants reach the detector 10 clocks after the placement,
and the detector and filter take 9, so D_T = 22 clocks (147 symbols at 2.4
Gbaud). The compensator removes all of it from the proportional path except
its own recursion of 2 clocks (13.3 symbols) and the per-vector hold of the
vector error. The proportional moving sum adds (M - 1) / 2 clocks on average
to the proportional path (half a clock in the gateway build). The integrator
sees the full delay, which is why the damping is 2.

The figures below come from ``scripts/timing_loop.py``, which models the loop
clock by clock with these delays, the moving sum, the half-vector offset
between a step and the detector's view of it, and the register values of the
programming steps above. The K error is that of the programmed gain against the true detector
gain, so 25% high makes the loop gain 20% low and 25% low makes it 33% high.

========  ===========  ============  ================  ===================
B_L*T     K error      phase margin  computed B_L*T    largest pole radius
========  ===========  ============  ================  ===================
1e-2      none         42 deg        0.0088 (-12%)     0.982
1e-2      25% high     45 deg        0.0059 (-41%)     0.977
1e-2      25% low      34 deg        0.0168 (+68%)     0.985
1e-2      11% high     44 deg        0.0073 (-27%)     0.979
1e-2      11% low      39 deg        0.0112 (+12%)     0.984
1e-3      none         67 deg        0.00101 (+1%)     0.998
1e-3      25% high     69 deg        0.00076 (-24%)    0.998
1e-3      25% low      62 deg        0.00153 (+53%)    0.998
1e-4      none         83 deg        0.000100 (0%)     0.9998
========  ===========  ============  ================  ===================

The phase margin is the smallest angular distance of the loop gain from -1 at
any unity-gain crossing. With a damping of 1 or less, the integrator, which
sees the full D_T, makes the loop at 1e-2 unstable or nearly so, and this is
why the damping is 2 at every bandwidth. The loop stays stable with K off by
25% either way, but its noise bandwidth at 1e-2 then moves by -41% to +68%.
The 20% bandwidth target therefore relies on the in-band gain control holding
the detector gain to its stated 11%.

At 200 ppm and 2.4 Gbaud the correction settles at 2.4e-4 samples per step.
Because the integrator takes the raw vector error, the linear model leaves
no static timing error. What remains is the rounding of ``e``, whose least
significant bit is 0.0098% of T divided by the symbols in the vector for
roll-off 0.2 at Es = 2^24, and the
integrator's resolution of 2^-48 samples per step. Had the compensator term
fed the integrator as well, the same offset would leave about 1.9% of T.

Measured results
----------------

The closed-loop testbench runs both builds at sps 2.4 (one vector per clock)
unless a run says otherwise, on a raised-cosine QPSK waveform of roll-off 0.2
with Es = 2^24 at the interpolator output and AWGN, and measures the timing error of every
on-time instant against the channel's true delay. The in-band level is held
constant, so the runs leave out the in-band gain spread. The noise bandwidth
is measured from the response to channel-delay steps of 0.05 T, taken as the
difference between a stepped loop and an identical loop without steps, with
the noise floor of the response tail subtracted. The runs of this section are
in the sum form, and the average form's are compared with them under Detector
form.

=================================================  ==================================
Run                                                Result
=================================================  ==================================
lock, B_L*T 1e-2, 200 ppm, 20 dB, K 25% high       locked after about 1,070 symbols,
                                                   rms 0.99% of T, mean 0.001% of T
                                                   (``lock_k25``)
lock, same, K 25% low                              locked after about 730 symbols,
                                                   rms 1.8% of T, mean -0.002% of T
mean error, 200 ppm, 20 dB, B_L*T 1e-2             -0.012% of T (``ppm200``)
mean error, 200 ppm, 20 dB, B_L*T 1e-3             -0.027% of T (rms 0.29% of T)
measured B_L*T at 1e-2, 20 dB                      0.0087 (-13%) (``bl_20db``)
measured B_L*T at 1e-2, 6 dB, same registers       0.0100 (0%), 398 steps (``bl_6db``)
measured B_L*T at 1e-2, telemetry (L = 4), 20 dB   0.0106 (+6%) (``bl_tm_20db``)
=================================================  ==================================

The timing error after lock at B_L*T 1e-3 is measured on every on-time instant
of 33,000 symbols against the channel's true delay, from clock 40,000 in the
telemetry build and clock 20,000 in the gateway build, with a noisy and a
noiseless loop on the same symbols (``jit_tm_*`` and ``jit_gw_*``). The
target is 1% of T.

Synthesized alone with the gateway parameters (``syn/synth.sh gateway OUT
rdm_ted``, ASAP7 slow corner, data pins, before placement), the unit has
139,656 cells and a worst slack of +220 ps at 2,778 ps, on the correction path
from ``i_cfg`` to ``o_corr``. The average's scale register (``scale4_r``) has
+1,791 ps. The unit has not been placed.

=============  =======  ===================  ===================
Build          Offset   rms at 20 dB         rms without noise
=============  =======  ===================  ===================
telemetry      0 ppm    0.29% of T           0.11% of T
telemetry      100 ppm  0.28% of T           0.11% of T
telemetry      200 ppm  0.29% of T           0.11% of T
gateway        0 ppm    0.33% of T           0.14% of T
gateway        100 ppm  0.25% of T           0.14% of T
gateway        200 ppm  0.28% of T           0.14% of T
=============  =======  ===================  ===================

Detector form
-------------

The reference equations average the errors of each clock. The average form
(``average`` = 1, the reset value) does so with the mean count of the
moving-sum window as the divisor (Vector error), and the sum form
(``average`` = 0) is kept as an option. With the gain registers of each form
derived as in Programming, both forms meet the targets in both builds.

The average was first built with each vector's own count as the divisor, as
in the reference. In the telemetry build at sps 2.4 the vectors hold 1, 2, 2
symbols in turn, so that divisor weighted the symbol of a one-symbol vector
twice as heavily as the others, and the self-noise of the detector reached the
loop at the period of that pattern. The window count (13 or 14 errors over 8
vectors there) keeps the weights within 8% of each other. The gateway vectors
hold 6 or 7 symbols at sps 2.4, and there the three forms measure alike.

All figures below come from the runs of ``dv/unit/loop`` named in the table,
the sum form without and the average with the ``+average`` option, on the same
symbols, noise and registers derived from the same bandwidth (Programming,
step 4). The rms timing error is at B_L*T 1e-3 and 20 dB, with the noiseless
loop's figure in parentheses. The targets are an rms timing error of at most
1% of T and a measured B_L*T within 20% of the programmed value. The column
"vector count" holds the figures of the earlier average, measured with the
same runs before the change, whose noiseless rms timing error was 0.81% to
0.90% of T in the telemetry build.

=========================  =========  ===============  ===============  ===============  ===================
Measurement                Build      Sum              Average          Vector count     Runs
=========================  =========  ===============  ===============  ===============  ===================
rms timing error, 0 ppm    telemetry  0.29% (0.11%)    0.31% (0.18%)    1.02% (0.90%)    ``jit_tm_0ppm``
rms timing error, 100 ppm  telemetry  0.28% (0.11%)    0.27% (0.16%)    0.90%            ``jit_tm_100ppm``
rms timing error, 200 ppm  telemetry  0.29% (0.11%)    0.30% (0.15%)    1.00%            ``jit_tm_200ppm``
rms timing error, 0 ppm    gateway    0.33% (0.14%)    0.34% (0.17%)    0.35%            ``jit_gw_0ppm``
rms timing error, 100 ppm  gateway    0.25% (0.14%)    0.26% (0.16%)    0.30%            ``jit_gw_100ppm``
rms timing error, 200 ppm  gateway    0.28% (0.14%)    0.30% (0.16%)    0.32%            ``jit_gw_200ppm``
B_L*T at 1e-2              telemetry  0.0106 (+6%)     0.0110 (+10%)    0.0125 (+25%)    ``bl_tm_20db``
B_L*T at 1e-2              gateway    0.0087 (-13%)    0.0087 (-13%)    0.0088 (-12%)    ``bl_20db``
B_L*T at 1e-3              telemetry  0.00102 (+2%)    0.00102 (+2%)    0.00109 (+9%)    ``bl_tm_1e3``
B_L*T at 1e-3              gateway    0.00104 (+4%)    0.00104 (+4%)    0.00105 (+5%)    ``bl_gw_1e3``
B_L*T at 1e-4              telemetry  0.000101 (+1%)   0.000102 (+2%)   0.000126 (+26%)  ``bl_tm_1e4``
B_L*T at 1e-4              gateway    0.000107 (+7%)   0.000108 (+8%)   0.000108 (+8%)   ``bl_gw_1e4``
B_L*T at 1e-2, sps 3.2     telemetry  0.0114 (+14%)    0.0114 (+14%)    not run          ``bl_tm_sps32``
B_L*T at 1e-2, sps 4.8     telemetry  0.0105 (+5%)     0.0105 (+5%)     not run          ``bl_tm_sps48``
B_L*T at 1e-2, sps 4.8     gateway    0.0113 (+13%)    0.0118 (+18%)    not run          ``bl_gw_sps48``
=========================  =========  ===============  ===============  ===============  ===================

The average-form runs carry the suffix ``_avg``. Those at 1e-2 and sps 2.4 and
the rms runs are in ``runs``, the others in ``runs_long``. In the telemetry
build at sps 4.8 no vector completes two symbols, so the two forms give the
same vector errors and the same figure. The ``lock_k25``, ``ppm200`` and ``dropout`` runs also run in the
average form (``_avg``). There the mean error at 200 ppm is -0.0040% of T at
B_L*T 1e-2 and -0.0167% of T at 1e-3, lock takes about 1,070 and 730
symbols with K 25% high and low, and after the dropout the telemetry build's
mean error is -0.10% of T with an rms of 0.30% of T (-0.042% and 0.28% in the
gateway build).

Proportional moving sum
-----------------------

The Gardner error of one symbol carries a large self-noise, mostly at high
frequency, and a vector with few symbols passes it almost whole through
``kp`` into c, so c jumps from one vector to the next. The controller gives a
vector's correction to every step that starts in that vector, and an instant
that lies on a lane boundary moves into the next vector when c is large,
taking the next correction instead. The number of steps that receive a
correction therefore falls as the correction rises, which turns the jumps
into a phase drift of about half the mean ``|c|`` for each instant on a
boundary. The drift exists only while instants lie within the spread of c
from a lane boundary, so it depends on the alignment of the instants to the
lanes and changes whenever the loop moves them. Without the moving sum, a
step of the channel delay that moved the instants off a boundary changed
that drift, and the integrator absorbed it with a step-response overshoot of
about 1.5 and up to 40% excess bandwidth. With the instants halfway between
boundaries (a channel delay of 0.2 samples at sps 2.4) the bandwidth was 28%
low. A clock offset sweeps the alignment and averages the drift out, which is
why the 30 ppm runs were within the target before the change. The greater sensitivity of the Gardner error to the
mid-symbol instant alone (2.57 per T against 0.62 per T for a common shift,
printed by ``scripts/timing_loop.py``) is not the cause, because its effect
does not depend on the alignment.

The moving sum over 32 samples cuts the jumps of c, because the self-noise of
consecutive symbols largely cancels over 7 to 13 symbols. The integrator takes
the vector error alone, the registers and the programming are unchanged,
and the loop analysis above includes the sum.

The runs are in ``dv/unit/loop``, at 20 dB with delay steps of 0.05 T, 0 ppm
and zero channel delay unless the condition says otherwise. Before is the
unit without the moving sum, after is the unit as it stands. Every figure in
the after column is within the 20% target.

=======================  ================================  =================  =================
Run                      Condition                         Before             After
=======================  ================================  =================  =================
``bl_tm_20db``           telemetry, sps 2.4, 1e-2          0.0137 (+37%)      0.0106 (+6%)
``bl_tm_1e3``            telemetry, sps 2.4, 1e-3          0.00114 (+14%)     0.00102 (+2%)
``bl_tm_1e4``            telemetry, sps 2.4, 1e-4          0.000109 (+9%)     0.000101 (+1%)
``bl_20db``              gateway, sps 2.4, 1e-2            0.0099 (-1%)       0.0087 (-13%)
``bl_gw_1e3``            gateway, sps 2.4, 1e-3            0.00107 (+7%)      0.00104 (+4%)
``bl_gw_1e4``            gateway, sps 2.4, 1e-4            0.000111 (+11%)    0.000107 (+7%)
``bl_gw_sps48``          gateway, sps 4.8, 1e-2            0.0140 (+40%)      0.0113 (+13%)
``bl_tm_sps32``          telemetry, sps 3.2, 1e-2          0.0109 (+9%)       0.0114 (+14%)
``bl_tm_20db_ramp4``     telemetry, 4-symbol delay ramp    0.0138 (+38%)      0.0106 (+6%)
``bl_tm_6db``            telemetry, 6 dB                   0.00988 (-1%)      0.0110 (+10%)
``bl_tm_midgrid``        telemetry, channel delay          0.00724 (-28%)     0.00971 (-3%)
                         0.0833 T (0.2 samples)
``bl_gw_midgrid``        gateway, same delay               0.00798 (-20%)     0.00813 (-19%)
``bl_tm_step15``         telemetry, steps of 0.15 T        0.00732 (-27%)     0.00816 (-18%)
``bl_tm_drift``          telemetry, 30 ppm                 0.00919 (-8%)      0.00983 (-2%)
``bl_tm_sps32_drift``    telemetry, sps 3.2, 30 ppm        0.00965 (-4%)      0.0101 (+1%)
``bl_tm_1e3_drift``      telemetry, 1e-3, 30 ppm           0.00103 (+3%)      0.00102 (+2%)
``bl_tm_1e4_drift``      telemetry, 1e-4, 30 ppm           0.0000981 (-2%)    0.000100 (0%)
``bl_gw_drift``          gateway, 30 ppm                   0.00845 (-16%)     0.00851 (-15%)
``bl_gw_sps48_drift``    gateway, sps 4.8, 30 ppm          0.00899 (-10%)     0.00922 (-8%)
``bl_gw_1e3_drift``      gateway, 1e-3, 30 ppm             0.00103 (+3%)      0.00103 (+3%)
``bl_gw_1e4_drift``      gateway, 1e-4, 30 ppm             0.000101 (+1%)     0.000101 (+1%)
=======================  ================================  =================  =================

The step response after the change peaks at 1.22 in ``bl_tm_20db`` and 1.18
in ``bl_tm_drift``, against 1.12 to 1.24 in the loop model. The runs at 1e-2
with 98 steps (``bl_20db``, ``bl_gw_sps48``) carry a noise floor of about a
tenth of the figure. The gateway runs sit near the model's -12% at every
alignment because a gateway vector already holds 3 to 7 symbols. The testbench
also prints the response of the stepped loop against its own error before
each rising step, without the reference loop, and it matches the difference,
so the figures describe the loop and not the measurement.

The ``dropout_tm`` and ``dropout_gw`` runs lock both loops at 200 ppm and
B_L*T 1e-3, then remove the vectors of loop A for 3,000 clocks with
``i_dropout`` active. The integrator is the same before and after the gap in
both builds (checked), and over the last quarter of the run the timing error
is 0.003% of T mean and 0.27% of T rms in the telemetry build, -0.037% and
0.27% of T in the gateway build, with the lock detector locked. The sample
time of the testbench stops with the vectors, so the gap adds no timing jump.

Not run: the loop at decimated rates with idle clocks between vectors, the
loop at Es/N0 below 6 dB, and the loop with the real interpolator and matched
filter.

Testbench
---------

The unit testbench (``dv/unit/ted``) drives a gateway and a telemetry instance
with placements from a reference NCO and random interpolants, and checks
``o_corr``, ``o_stat`` and ``o_evt`` in every clock against a model written
from this chapter. The ``symbols`` run switches between sps 2.4, 3.3 and 4.8
every 2,000 vectors and checks that the detector counts exactly one error per
on-time interpolant after the first. The ``filter`` run changes the gains,
``comp_sd``, ``hold``, ``clear`` and the detector form at random, drives
dropouts of 1 to 40 clocks and W over its range, so the saturations, the
clearing of both histories and the lock detector's hysteresis are exercised.
The
closed-loop runs are described under measured results above. In the ``bl``
mode of ``dv/unit/loop`` the options ``+blt``, ``+step_size``,
``+step_period``, ``+ppm`` and ``+delay`` (channel delay in T) set the
programmed bandwidth, the step and the channel, and the runs at 1e-3 and 1e-4,
the 30 ppm runs and the alignment runs are in ``runs_long``.
