Timing detector and loop filter (rdm_ted)
=========================================

``rdm_ted`` closes the timing loop. It forms the Gardner error of every symbol
completed in a vector, sums the errors of the vector, and runs a PI loop
filter whose proportional path is delay-compensated (a Smith predictor) with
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
``i_hold``         in         integrator hold from ``rdm_commit`` (level)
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

``e = floor((S + 2^9) / 2^10)``,

which rounds half up, so it carries no rounding bias into the integrator.
``e`` is signed, with ``|e|`` at most ``(LANES / 2) * 2^22``, and never
saturates. A vector with ``n`` = 0 produces no update, and the loop filter
keeps its state.

The errors are summed rather than averaged so that every symbol has the same
weight. The number of symbols in a vector follows a pattern set by the step
(1, 2, 2 at sps 2.4 in the telemetry build), and weighting each vector's
average equally would modulate the detector output at the period of that
pattern and fold the Gardner self-noise near that frequency into the loop
band. The gain of ``e`` is therefore ``n K`` per vector, and ``v K`` on
average, where ``v`` is the number of symbols per vector.
The Gardner error falls as the instants move late, so with timing error
``x`` in samples (positive late) the mean of ``e`` is ``-n K x`` near lock.

Loop filter
-----------

The proportional value ``P`` and the integrator ``I`` are signed 50-bit values
in units of 2^-48 samples per step. For each update with vector error ``e``:

- ``a = sat_50(floor(e * kp_mant * 2^32 / 2^kp_exp))``,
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
update or the correction ``c`` saturated. Each such clock counts as one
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
vector sum and ``n``                   4             up to four partial sums
vector error                           5             ``e``, rounded ``S``
gain mantissas                         6             ``e * kp_mant``, ``e * ki_mant``
exponent shifts                        7             ``a``, ``b``
integrator                             8             ``P``, ``I``
correction                             9             ``o_corr``
=====================================  ============  ===========================

A vector presented on ``i_valid`` in cycle t updates ``P`` and ``I`` at edge
t + 8 and first reaches ``o_corr`` in cycle t + 9. With the controller's three
clocks from ``i_corr`` to its placement register, ``TED_LAT`` is 11 and
``LOOP_DELAY`` (D_T) is 1 + 10 + 11 = 22 clocks. When the last vector of a lock
window is presented in cycle t, ``lock_metric`` changes in cycle t + 7 and
``lock`` with its event in cycle t + 9. The lock detector is not part of the
loop.

All loop state is reset: ``F``, ``P``, ``I``, ``o_corr``, the stage valid bits,
the lock detector's counters and sums, ``lock``, ``lock_metric`` and the
events are 0 after reset. The carried interpolants and the pipeline data are
not reset.

Programming
-----------

Software derives the registers from the loop noise bandwidth ``BLT`` (B_L
times T, 1e-4 to 1e-2), the step H, the lanes L and the detector gain K:

1. ``sps = 2 H``, symbols per vector ``v = L / sps``, instants per vector
   ``n = 2 v``.
2. ``K`` is the detector gain of one symbol in units of ``e`` per sample of
   timing error,
   ``K = kappa * Es / (2^10 * sps)``, where ``Es`` is the mean on-time energy
   ``y.re^2 + y.im^2`` at the interpolator output and ``kappa`` is the slope
   of the Gardner S-curve per symbol period for unit ``Es`` with a
   raised-cosine pulse (0.157, 0.314, 0.624 and 1.078 for roll-off 0.05,
   0.10, 0.20 and 0.35, from ``scripts/timing_loop.py``).
3. With damping ``zeta`` = 2, ``b = BLT * v / (1 + 5.5 BLT v)`` and
   ``theta = b / (zeta + 1 / (4 zeta))``,
   ``g_p = 4 zeta theta / (1 + 2 zeta theta + theta^2)`` and
   ``g_i = 4 theta^2 / (1 + 2 zeta theta + theta^2)``. The factor
   ``1 + 5.5 BLT v`` corrects for the residual delay of the compensated loop.
4. ``kp = g_p * 2^16 / (K n v)``. ``kp_exp`` is the least exponent >= 0 with
   ``kp * 2^kp_exp >= 2^15`` and ``kp_mant = round(kp * 2^kp_exp)``, clipped to
   65535. ``ki_mant`` and ``ki_exp`` follow from ``g_i`` the same way.
5. ``G = kp_mant * 2^(-16 - kp_exp) * K * v`` and ``comp_sd`` holds the three
   signed powers of two nearest to G, taken greedily from the remainder.

Loop analysis
-------------

The loop is analysed per clock with one vector per clock, which is the 2.4
Gbaud gateway case (L = 16, sps 2.4, 6.67 symbols and 13.3 instants per
clock). A correction reaches the placement 3 clocks after it leaves the
detector, the interpolants reach the detector 10 clocks after the placement,
and the detector and filter take 9, so D_T = 22 clocks (147 symbols at 2.4
Gbaud). The compensator removes all of it from the proportional path except
its own recursion of 2 clocks (13.3 symbols) and the per-vector hold of the
vector error. The integrator sees the full delay, which is why the damping
is 2.

The figures below come from ``scripts/timing_loop.py``, which models the loop
clock by clock with these delays, the half-vector offset between a step and
the detector's view of it, and the register values of the programming steps
above. The K error is that of the programmed gain against the true detector
gain, so 25% high makes the loop gain 20% low and 25% low makes it 33% high.

========  ===========  ============  ================  ===================
B_L*T     K error      phase margin  computed B_L*T    largest pole radius
========  ===========  ============  ================  ===================
1e-2      none         43 deg        0.0089 (-11%)     0.982
1e-2      25% high     46 deg        0.0060 (-40%)     0.978
1e-2      25% low      36 deg        0.0167 (+67%)     0.985
1e-2      11% high     45 deg        0.0073 (-27%)     0.977
1e-2      11% low      41 deg        0.0112 (+12%)     0.984
1e-3      none         68 deg        0.00101 (+1%)     0.998
1e-3      25% high     70 deg        0.00076 (-24%)    0.998
1e-3      25% low      63 deg        0.00152 (+52%)    0.998
1e-4      none         83 deg        0.000100 (0%)     0.9998
========  ===========  ============  ================  ===================

The phase margin is the smallest angular distance of the loop gain from -1 at
any unity-gain crossing. With a damping of 1 or less, the integrator, which
sees the full D_T, makes the loop at 1e-2 unstable or nearly so, and this is
why the damping is 2 at every bandwidth. The loop stays stable with K off by
25% either way, but its noise bandwidth at 1e-2 then moves by -40% to +67%.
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

The closed-loop testbench runs both builds at sps 2.4 (one vector
per clock) on a raised-cosine QPSK waveform of roll-off 0.2 with Es = 2^24 at
the interpolator output and AWGN, and measures the timing error of every
on-time instant against the channel's true delay. The in-band level is held
constant, so the runs leave out the in-band gain spread. The noise bandwidth
is measured from the response to channel-delay steps of 0.05 T, taken as the
difference between a stepped loop and an identical loop without steps, with
the noise floor of the response tail subtracted.

=================================================  ==================================
Run                                                Result
=================================================  ==================================
lock, B_L*T 1e-2, 200 ppm, 20 dB, K 25% high       locked after about 1,100 symbols,
                                                   rms 1.1% of T, mean 0.022% of T
lock, same, K 25% low                              locked after about 730 symbols,
                                                   rms 2.1% of T, mean 0.011% of T
mean error, 200 ppm, 20 dB, B_L*T 1e-2             -0.006% of T
mean error, 200 ppm, 20 dB, B_L*T 1e-3             -0.029% of T (rms 0.30% of T)
measured B_L*T at 1e-2, 20 dB                      0.0099 (-1%)
measured B_L*T at 1e-2, 6 dB, same registers       0.0106 (+6%), 398 steps
measured B_L*T at 1e-2, telemetry (L = 4), 20 dB   0.0137 (+37%), outside the 20%
                                                   target
=================================================  ==================================

The timing error after lock at B_L*T 1e-3 is measured on every on-time instant
of 33,000 symbols against the channel's true delay, from clock 40,000 in the
telemetry build and clock 20,000 in the gateway build, with a noisy and a
noiseless loop on the same symbols. The target is 1% of T.

=============  =======  ===================  ===================
Build          Offset   rms at 20 dB         rms without noise
=============  =======  ===================  ===================
telemetry      0 ppm    0.54% of T           0.47% of T
telemetry      100 ppm  0.51% of T           0.45% of T
telemetry      200 ppm  0.50% of T           0.39% of T
gateway        0 ppm    0.36% of T           0.19% of T
gateway        100 ppm  0.27% of T           0.19% of T
gateway        200 ppm  0.31% of T           0.19% of T
=============  =======  ===================  ===================

Detector form
-------------

The reference equations average the errors of a vector (per-clock average,
detector gain K). This unit sums them and software programs the gains with
the nominal symbols per vector v (gain n K per vector, v K on average). The
deviation stands. The figures for each form are:

======================================  ==========================  ===========================
Measurement                             Sum (this unit)             Per-clock average
======================================  ==========================  ===========================
telemetry rms timing error, 1e-3,       0.54%, 0.51%, 0.50% of T    0.84%, 1.05%, 1.14% of T
20 dB, 0, 100, 200 ppm                  (``jit_tm_*`` runs)         (same runs on an earlier
                                                                    averaging variant of the
                                                                    unit, not in the tree)
telemetry B_L*T at 1e-2, 20 dB          0.0137 (+37%)               not measured
                                        (``bl_tm_20db``)
gateway B_L*T at 1e-2, 20 dB            0.0099 (-1%) (``bl_20db``)  not measured
======================================  ==========================  ===========================

Noise bandwidth at few symbols per vector
-----------------------------------------

The telemetry build misses the 20% bandwidth target at 1e-2, and the cause
is not specific to that build. The excess grows as the symbols per vector v
fall:

=======================================  ==========  ==================  ================
Run (``dv/unit/loop``)                   v           measured B_L*T      file
=======================================  ==========  ==================  ================
``bl_20db`` (gateway, sps 2.4)           6.67        0.0099 (-1%)        ``runs``
``bl_gw_sps48`` (gateway, sps 4.8)       3.33        0.0140 (+40%)       ``runs_long``
``bl_tm_20db`` (telemetry, sps 2.4)      1.67        0.0137 (+37%)       ``runs``
``bl_tm_20db_ramp4`` (same, 4-symbol     1.67        0.0138 (+38%)       ``runs_long``
delay ramp in place of the step)
``bl_tm_sps32`` (telemetry, sps 3.2)     1.25        0.0109 (+9%)        ``runs_long``
=======================================  ==========  ==================  ================

In every case with v below about 3.5 the step response overshoots to about
1.45 and then decays with the time constant of the integrator zero, where the
loop model above predicts 1.12 to 1.24, so the integrator is charged about
four times more than the linear loop predicts. The ramp run shows that a
delay step landing between the instants of one symbol error is not the
cause. The excess follows the symbols per vector and not the build, so it is
not in the telemetry RTL. One candidate is that the Gardner error is about
four times more sensitive to the mid-symbol instant alone (2.57 per T for
roll-off 0.2, printed by ``scripts/timing_loop.py``) than to a common shift
of its three instants (0.62 per T), so it reacts to a change of step between
the two halves of a symbol, which the loop analysis, with the detector as a
pure gain on the timing, leaves out. This was not confirmed. The cause is
open and no fix is in the unit. The bandwidth at 1e-3 and 1e-4 was not
measured in either build, because the step method needs runs of several
million clocks there.

The ``dropout_tm`` and ``dropout_gw`` runs lock both loops at 200 ppm and
B_L*T 1e-3, then remove the vectors of loop A for 3,000 clocks with
``i_dropout`` active. The integrator is the same before and after the gap in
both builds (checked), and over the last quarter of the run the timing error
is -0.037% of T mean and 0.29% of T rms in the telemetry build, 0.003% and
0.56% of T in the gateway build, with the lock detector locked. The sample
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
``comp_sd``, ``hold`` and ``clear`` at random and drives W over its range, so
the saturations and the lock detector's hysteresis are exercised. The
closed-loop runs are described under measured results above.
