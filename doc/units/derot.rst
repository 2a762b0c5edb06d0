Derotator
=========

The derotator (``rdm_derot``) multiplies every sample by the conjugate of a
phasor from a 32-bit phase NCO, so a carrier at +f cycles per sample is
moved to zero frequency when the NCO runs at f. The NCO frequency is the
programmed offset plus a Doppler-ramp accumulator plus the FLL steering
input. The NCO advances by one frequency step per valid sample and the ramp
by one ramp step per valid vector. The unit takes at most one vector of L
samples per clock, has no backpressure and has a fixed latency of 11 clocks.
Each output vector carries the frequency that was applied to it.

Ports
-----

=====================  =========  ==================================================
Port                   Direction  Use
=====================  =========  ==================================================
``i_cfg``              in         ``derot_cfg_t``, offset, ramp and ramp controls
``i_fll_freq``         in         FLL steering, same format as the frequency
``i_rescale``          in         one-clock pulse, scales the ramp accumulator
``i_rescale_shift``    in         signed 4-bit s, the scale is 2^s (s = -8 to 7)
``i_valid``            in         input vector valid
``i_vec``              in         L input samples, sample 0 oldest
``o_valid``            out        output vector valid, 11 clocks after ``i_valid``
``o_vec``              out        L derotated samples, same scale as the input
``o_freq``             out        frequency F applied to the vector (signed)
``o_stat``             out        ``derot_stat_t``
``o_evt``              out        ``derot_evt_t``
=====================  =========  ==================================================

``o_vec`` and ``o_freq`` are undefined while ``o_valid`` is low.

Formats
-------

Notation is as in the front-end section: two's-complement integers,
``floor`` toward minus infinity, ``sat_N`` the clamp to N-bit signed, and the
cycle in which a value is presented.

====================  ==========================================================
Quantity              Format
====================  ==========================================================
phase                 32-bit unsigned, cycles times 2^32, wraps modulo 2^32
frequency F           32-bit signed, cycles per sample times 2^32
``freq``              32-bit signed, same scale as F
``ramp``              32-bit signed, F times 2^24 per vector
ramp accumulator R    56-bit signed, F times 2^24, saturating
phasor                16-bit signed per rail, unit magnitude at 2^14
samples               12-bit signed, full scale 2^11
====================  ==========================================================

Only the phase accumulator and the lane phases wrap, and they are meant to.

Frequency
---------

Let R be the ramp accumulator, reset to zero. For the vector presented in
cycle c, R, ``i_cfg.freq`` and ``i_fll_freq`` are read in cycle c, and

``F = sat_32(freq + floor(R / 2^24) + fll)``

is computed exactly before the clamp. In the same cycle R is updated: while
``ramp_clear`` is set R becomes zero (in any cycle, valid or not), and
otherwise, on a valid vector with ``ramp_en`` set, R becomes
``sat_56(R + ramp)``. R carries 24 bits below the frequency LSB because a
Doppler rate of a satellite pass is far below one frequency LSB per vector
at every sample rate of the block. So the first vector after a clear uses R = 0 and the
next one uses ``ramp``. While ``ramp_en`` is clear R holds its value and
still adds to the frequency.

R is a frequency per sample, so a change of the sample rate by a change of
decimation must scale it. In a cycle with ``i_rescale`` high and
``ramp_clear`` low, R becomes

``sat_56(R 2^s)`` for s >= 0, and ``floor((R + 2^(-s-1)) / 2^(-s))`` for s < 0,

with s = ``i_rescale_shift``, in place of the ramp update of that cycle. A
vector presented in the same cycle uses the old R, and its ramp update is
skipped.
``ramp_clear`` takes precedence over ``i_rescale``. The offset ``freq`` and
the ramp step are rescaled by software, and the FLL steering by its own
loop. A decimation by 2^k more gives s = k, a decimation by 2^k less gives
s = -k.

Phase
-----

Let Phi be the phase accumulator, reset to zero. For the valid vector with
frequency F, the base phase B is the value of Phi before the vector, and
Phi then becomes ``(Phi + L F) mod 2^32``. The phase of lane l (l = 0 to
L - 1) is

``theta_l = (B + l F) mod 2^32``.

The NCO thus keeps a continuous phase across changes of frequency, and a
vector's lanes continue from the last lane of the vector before it.

Phasor
------

The phasor of a lane comes from a 64-entry quarter-wave table and a
first-order correction. With q = theta[31:30], c = theta[29:24] and
k = theta[23:16] (bits 15 to 0 of theta are not used):

1. Table entries, for c = 0 to 63, are ``C[c] = round(16384 cos(2 pi (c + 0.5) / 256))``
   and ``S[c] = round(16384 sin(2 pi (c + 0.5) / 256))``, rounded to
   nearest (no entry is a tie).
2. Quadrant: (Cq, Sq) is (C, S) for q = 0, (-S, C) for q = 1, (-C, -S) for
   q = 2 and (S, -C) for q = 3.
3. Fine angle: delta = k - 128 (range -128 to 127), and
   ``e = floor((12868 delta + 128) / 256)``, where 12,868 is round(pi 2^12).
   e is the residual angle in radians times 2^19.
4. Phasor: ``P_i = Cq - floor((Sq e + 2^18) / 2^19)`` and
   ``P_q = Sq + floor((Cq e + 2^18) / 2^19)``.

Within one table cell the residual angle is at most 0.0123 rad, so the
first-order step leaves a magnitude error below 7.6e-5. With the table's
rounding and the dropped phase bits (a fixed phase bias of 2^-17 cycles) the
phasor error is below -75 dB, well inside the 45 dB fixed-point MER budget of
the chain, and the output rounding of the complex product dominates the
unit's own error.

Complex product
---------------

With x the input sample and P its lane's phasor,

``y_i = sat_12(floor((x_i P_i + x_q P_q + 2^13) / 2^14))``

``y_q = sat_12(floor((x_q P_i - x_i P_q + 2^13) / 2^14))``

and y is ``o_vec``. The sums are exact before the rounding. A clamp is
possible because a rotated full-scale sample can reach 2,896 on one rail.

Timing
------

==================================  =====================================
Event                               Cycle, for a vector presented in c
==================================  =====================================
R, ``freq``, ``i_fll_freq`` read     c
R updated or rescaled (held from)   c + 1
Phi read and updated (held from)     c + 2 and c + 3
``o_evt.freq_sat``                  c + 2
``o_valid``, ``o_vec``, ``o_freq``  c + 11
``o_evt.mult_sat``                  c + 12
``o_stat.freq`` updated             c + 12
==================================  =====================================

Register fields
---------------

================  =====  =======================================================  =====
Field             Width  Meaning                                                  Reset
================  =====  =======================================================  =====
``freq``          32 s   programmed offset, cycles per sample times 2^32          0
``ramp``          32 s   ramp step added to R once per valid vector, F x 2^24     0
``ramp_en``       1      advance the ramp accumulator                             0
``ramp_clear``    1      hold the ramp accumulator at zero while set              0
================  =====  =======================================================  =====

A ramp of r Hz/s at sample rate fs and L samples per vector is
``ramp = round(r L 2^56 / fs^2)``. One LSB is about 29 Hz/s in the gateway at
5.76 GS/s and 7.2 Hz/s in the telemetry build at 1.44 GS/s, and a decimation
by 2^k makes it 4^k times finer, so the specified Doppler rate of 10 kHz/s is
set to better than 0.3% at every rate.

Status and events
-----------------

==================  ==============================================================  =====
Field               Meaning                                                         Reset
==================  ==============================================================  =====
``o_stat.freq``     F of the last vector presented on ``o_vec``                     0
``o_evt.freq_sat``  one-clock pulse, F, the ramp update or a rescale clamped         0
``o_evt.mult_sat``  samples of a vector whose y clamped on either rail              0
==================  ==============================================================  =====

Both events are zero in every cycle that carries no vector, except for a
``freq_sat`` pulse from a rescale in cycle c, which is presented in cycle
c + 2 with or without a vector. A sample counts once however many of its
rails clamp.
