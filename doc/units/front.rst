Front end
=========

The front end (``rdm_front``) removes the DC offset, corrects IQ gain and
phase imbalance and applies the wideband AGC, in that order, on every sample
at the full input rate. It takes at most one vector of L samples per clock,
has no backpressure and has a fixed latency of 6 clocks. Each of the three
corrections is driven by a slow loop whose accumulator is updated once per
valid vector from a statistic summed over the L lanes. Each loop can be frozen
or overridden by register. A gear runs the DC and IQ loops at a fast shift
after reset and after a dropout and steps them down to their tracking shifts,
and a fade holds all three loops for a bounded time.

Ports
-----

=================  =========  =====================================================
Port               Direction  Use
=================  =========  =====================================================
``i_cfg``          in         ``front_cfg_t``, loop controls and override values
``i_restart``      in         gear restart, ``start`` of the dropout watchdog
``i_valid``        in         input vector valid
``i_vec``          in         L input samples, sample 0 oldest
``o_valid``        out        output vector valid, 6 clocks after ``i_valid``
``o_vec``          out        L corrected samples
``o_stat``         out        ``front_stat_t``, the estimates in use
``o_evt``          out        ``front_evt_t``, saturation counts and pulse
``o_loud``         out        the output level is loud (level)
=================  =========  =====================================================

``o_vec`` is undefined while ``o_valid`` is low.

Notation
--------

All values are two's-complement integers unless called unsigned. A sample is
12-bit signed with full scale 2^11, and the input and the output have the
same scale. ``floor`` rounds toward minus infinity, which is what an
arithmetic right shift does. ``sat_N(v)`` clamps v to the N-bit signed range
[-2^(N-1), 2^(N-1) - 1], and a value changed by the clamp is saturated.
``top(a)`` is bits 31 to 16 of a 32-bit accumulator. A cycle is the one in
which a value is presented on a port or held by a register, so a vector
presented on ``i_vec`` in cycle c appears on ``o_vec`` in cycle c + 6.
``log2 L`` is 4 in the gateway build and 2 in the telemetry build.

Data path
---------

For each lane, with x the input sample (rails ``x_i`` and ``x_q``) of the
vector presented in cycle c, the unit computes the following. Every step is
exact apart from the clamps and the two roundings shown.

=============  ==============================================================  ======  =========
Step           Formula                                                         Width   Estimate
=============  ==============================================================  ======  =========
DC removal     ``u = sat_16(16 x - d)`` on each rail                           16      cycle c
IQ correction  ``v_i = u_i``                                                   16      cycle c+1
..             ``v_q = sat_16(u_q + floor((g u_q + p u_i + 2^14) / 2^15))``    16      cycle c+1
AGC            ``y = sat_12(floor((a v + 2^15) / 2^16))`` on each rail         12      cycle c+4
=============  ==============================================================  ======  =========

The estimates are d (``dc_re`` for the I rail and ``dc_im`` for the Q rail,
16-bit signed, full scale 2^15), g (IQ gain deviation, 16-bit signed, so the
Q-rail gain is 1 + g / 2^15), p (IQ phase term, 16-bit signed, fraction
2^-15) and a (AGC gain, 16-bit unsigned with 12 fraction bits, so 4,096 is
unity and the range is 0 to just under 16). Each estimate is ``top`` of its
accumulator, read in the cycle given in the last column. y is ``o_vec``.

Loops
-----

Each loop has a 32-bit accumulator with its estimate in the upper 16 bits.
The accumulator changes at most once per clock, by the first rule that
applies:

1. While the loop's override bit is set, the accumulator is loaded with the
   override value in bits 31 to 16 and zero below.
2. While the loop's freeze bit is set, the accumulator holds.
3. When the statistic of a valid vector is ready, the accumulator takes
   ``acc + inc``, clamped to its range. A clamp pulses ``loop_sat``.
4. Otherwise the accumulator holds.

The statistic of the vector presented in cycle c is ready in cycle c + K - 1,
the shift is read in that cycle, and the new accumulator value is held from
cycle c + K. The override and freeze bits act in the cycle in which they are
seen, and the loaded value is held from the next cycle.

==========  ====================================  ===============================  =============  ===========
Loop        Statistic over the L lanes            inc                              Range          K
==========  ====================================  ===============================  =============  ===========
DC          ``S = sum(u)`` on each rail           ``floor(S 2^(8 - s_dc))``        signed 32-bit  2 + log2 L
IQ gain     ``S = sum(abs(v_i) - abs(v_q))``      ``floor(S 2^(8 - s_iq))``        signed 32-bit  6 + log2 L
IQ phase    ``S = sum(c)`` (c below)              ``floor(S 2^(8 - s_iq))``        signed 32-bit  6 + log2 L
AGC         ``E = L 2^7 T - sum(y_i^2 + y_q^2)``  ``floor(E 2^(-agc_shift))``      0 to 2^32-1    10 + log2 L
==========  ====================================  ===============================  =============  ===========

s_dc and s_iq are the shifts of the current gear step (see below), read in the
same cycle as the statistic.

The IQ phase term of a sample is
``c = (v_i >= 0 ? -v_q : v_q) + (v_q >= 0 ? -v_i : v_i)``, formed at 18 bits.
Both cross terms are needed. A 90-degree rotation of the signal negates c, so
c has zero mean for every constellation with that symmetry (QPSK, 8PSK,
16APSK, 32APSK) at any carrier phase. The first term alone lacks this
property. Its mean is zero only at particular carrier phases, and elsewhere it
drives p away from zero with no imbalance present.

The DC loop runs one accumulator per rail (``dc_re`` on u_i, ``dc_im`` on
u_q) with shared controls. The IQ statistics are taken on v, and the AGC
statistic on the 12-bit output y with T = ``agc_target``, which is read one
cycle before the shift (cycle c + K - 2). Counted from the
output, the AGC accumulator's new value for the vector presented on
``o_vec`` in cycle c_o is held from cycle c_o + 4 + log2 L. ``agc_target`` is
the wanted mean power per complex output sample in units of 2^7 LSB^2, so a
target of 2,048 gives an RMS magnitude of 512 LSB (12 dB below full scale).
The absolute values are formed at 17 bits, so abs(-32768) is 32,768. All
statistics and sums are exact, and only the accumulators clamp.

Input level and fade
--------------------

The front end acquires, without software, any input whose mean power per
complex sample is from 256 LSB^2 (16 LSB RMS, 42 dB below a full-scale
sample) up to full scale. With the reset targets, an input down to 32 LSB RMS
is brought to ``agc_target`` by the AGC alone. Below that the AGC gain stops
at its limit (just under 16), and the in-band gain of the matched filter,
which follows the same rules, makes up the rest.

The AGC compares the output power of the vector presented in cycle c with the
target in cycle c + 8 + log2 L, with the T read for its error. A vector is
faint when ``256 sum(y_i^2 + y_q^2) < L 2^7 T`` (more than 24 dB below the
target) and near when ``16 sum(y_i^2 + y_q^2) >= L 2^7 T`` (no more than
12 dB below it). The loop keeps three registers, all cleared by reset: the
fade flag, a settled flag and a 13-bit hold count. They change once per
clock, in this order, and the new values are held from the next cycle:

1. While the fade flag is set, the hold count is incremented. A flag that has
   been set for 2^13 clocks (hold count 8,191) is cleared instead, together
   with the settled flag and the count.
2. A faint vector then sets the fade flag to the settled flag. A near
   vector, or any vector that is not faint while the fade flag is clear,
   clears the fade flag and the count, and sets the settled flag if the
   level average A of the cycle before (Level flags, below) is within 12 dB
   of the target (``16 A >= L 2^7 T``). A vector that is neither faint nor
   near leaves a set fade flag and its count as they are.

A fade therefore ends early only on a vector within 12 dB of the target, and
the loop settles on its level average rather than on one vector. Both rules
matter at the lowest symbol rates, where the L samples of a vector are nearly
equal and the power of single vectors spreads widely. After a level step down
of 20 or 30 dB in the telemetry build, a vector rises above the faint level
now and then, and would restart the hold each time if it ended the fade. While
the gain winds up from far below the target, single vectors come near long
before the level does, and a loop settled by one of them would hold the faint
vectors that follow for up to 2^13 clocks.

The AGC skips rule 3 of the loops in every cycle in which the fade flag is
set. So a fade with valid high holds the gain from a settled loop for up to
2^13 clocks (23 us at 360 MHz), and the signal comes back at the level it
left. Winding the gain up through a fade instead would bring the signal back
too hot by the depth of the fade. A loop that has not settled, after reset or
after a hold has run out, never takes a vector as a fade, so it winds the gain
up from any level, and after a level step of any depth it starts to wind at
the latest 2^13 clocks after the step. Taking every faint vector as a fade,
as a single compare would, locks a signal that arrives more than 24 dB below
the target at the present gain out for good.

The hold is kept short because the in-band loop's fade flag also holds the
timing loop's integrator (Matched filter and in-band gain chapter). The rate
that the timing loop then keeps carries its own noise, so with the signal
still present the timing drifts for as long as the hold lasts. A hold of 2^13
clocks bridges a fade of a few thousand clocks. When it starts, a hold cannot
tell a level step down from a fade, so the frames received while it lasts are
closed as aborted (Level flags, below).

A step up of the level is never held. The loop brings the level down at its
own rate, and until then the output clips and each clipped sample counts in
``agc_sat``. While the level is loud (below), the frames received are closed
as aborted.

Level flags
-----------

The loop also keeps a level average A, a loud flag and a low flag, all
cleared by reset. With the power P of each vector, in the cycle of its error,
A takes ``A + floor((P - A) / 16)``, so it follows the output power over about
16 vectors. In every cycle, with the A of the cycle before, the loud flag takes
``A > L 2^9 T`` (more than 6 dB above the target) and the low flag takes
``4 A < L 2^7 T`` (more than 6 dB below it).

``rdm_front_agc`` gives the fade, loud and low flags on ``o_fade`` (the fade
flag as it is), ``o_loud`` and ``o_low``, the last two while ``agc_override``
and ``agc_freeze`` are both clear, because a gain set or frozen by software is
no reference for the level. A loud output comes after a level step up, and after a fade that outlasts the
hold, through which the gain has wound up towards its limit. A low output
comes from reset until the gain has wound up, after a hold has run out on a
level step down, and during a fade that outlasts the hold.

The front end does not export its low or fade flag. Its fade flag judges
every vector of the wideband signal, and at the lowest symbol rates in the
telemetry build a vector of four samples near a zero crossing of the
narrowband signal is faint now and then, which as a mark closed clean frames.
The in-band loop sees the same fade or level step down. At the lowest input
level the
wideband output is 6 dB below its target with the gain at its limit, and after
a level step the wideband gain winds up more slowly than the in-band gain
makes up the level (in the telemetry build, from reset at 16 LSB RMS, it is
still about 16 dB low when timing and frame lock are reached). The in-band low
flag covers the level that reaches the interpolators.

The level is steady while none of the four outputs named below is set, and
``rdm_top`` forms this as

``level_steady = !(front.o_loud | mfilt.o_fade_hold | mfilt.o_loud | mfilt.o_low)``

While it is set, the in-band gain is not held by a fade, neither stage is loud, and the
in-band level that reaches the interpolators and the equalizer, averaged over
16 vectors, is within 6 dB of its target. Every word that reaches the frame
synchronizer while ``level_steady`` is clear is marked, and carrier recovery
closes its frame as aborted (carrier recovery chapter, Frames received at a
loud level). This covers a level step up until the gain has come down, a fade
hold, which cannot tell a level step down from a fade when it starts, and the
in-band wind-up after a hold has run out. The in-band loop's loud flag also
holds the timing loop (Matched filter and in-band gain chapter), because the
timing detector's gain grows with the square of the level.

The fade flag is read in cycle c + 9 + log2 L for the vector presented in
cycle c, the cycle of its AGC update. In every cycle in which the flag is set
while ``agc_override`` and ``agc_freeze`` are both clear, the DC and IQ loops
also skip rule 3, and the gear does not count. The IQ statistics of a faded
input measure the residual DC and not the imbalance, and the DC estimates
should come back from a fade as they went in. With the AGC overridden or
frozen the target is no reference for the signal level, so the flag holds
nothing. The three registers follow their rules whatever the override and
freeze bits.

When a hold runs out, the input has stayed faint for 2^13 clocks, and the DC
estimate is moved to the mean offset of that weak input. While the DC and IQ
loops are held, the unit sums the DC statistic S of each rail over the first
2^12 valid vectors, and it clears the sums and their count in every cycle in
which the loops are not held. In the cycle in which the hold runs out (fade
flag set, hold count 8,191, ``o_hold_end`` of ``rdm_front_agc``), with 2^12
vectors summed and ``dc_override`` and ``dc_freeze`` clear, each DC
accumulator takes ``sat_32(acc + 2^16 m)`` in place of holding, with the
rounded mean residual of its rail
``m = floor((S + 2^(11 + log2 L)) / 2^(12 + log2 L))``. This is needed
because the DC estimate also holds the line of the unique word and header
(Loop gains), which scales with the signal. After a level step down of 30 dB
the line taken at the old level is 30 dB too large for the new signal, and
the tracking shift would take 2^18 clocks or more to remove it. A line of
1.5 LSB left on an input of 16 LSB RMS limits the MER to about 20 dB. A hold
that ends because the signal came back leaves the estimate as it went in.

Loop gains
----------

An integrating loop whose estimate lags its statistic by K clocks stays
stable while its per-vector gain is below 2 sin(pi / (4K + 2)), which is
about 0.075 for the AGC at L = 16 (K = 14). The per-vector gain is
L 2^-(8 + dc_shift) for the DC loop. For the AGC at gain a (as a real
number) and mean output power P (LSB^2) it is 2 L P 2^-(28 + agc_shift) / a.
At L = 16, P = 2^18 and unity gain this is 2^-(5 + agc_shift), so every shift
is stable there, while a target near full scale needs ``agc_shift`` of 2 or
more. The gain of the IQ gain loop is about L m 2^-(23 + iq_shift), where m is
the mean absolute value of a rail of u, so at L = 16 and m = 9,000 (a tone
of 900 LSB) a shift of 2 gives a time constant of about 230 vectors. The IQ
phase loop has up to twice that gain, because both of its cross terms
respond to an imbalance when the rails pass through zero often, as they do
for a shaped signal. The IQ statistics are sign-based and noisy, so a small
shift is used only to acquire and a larger one to track, which is what the
gear does.

A loop also takes up the signal's own content that falls inside its
bandwidth. The DC loop at shift s is a notch about ``f_s 2^-(8 + s) / pi``
wide at sample rate ``f_s``. It removes a fraction of about
``pi f_s 2^-(9 + s) / R_s`` of the power of a signal at symbol rate ``R_s``,
and its estimate wanders by the same amount. At the lowest symbol rate
(``f_s / R_s`` = 153.6) that is -29 dB at shift 8. The IQ loops wander less
at equal shift because their gain is lower, but at shift 12 their wander
still costs several dB of noiseless MER there. Software therefore sets the
tracking shifts by the decimation:

==============  ============  ============
Decimation      ``dc_shift``  ``iq_shift``
==============  ============  ============
2^5             14            15
2^0 to 2^4      14            12
==============  ============  ============

The second row is the reset value. With the first row the gear steps up to
shift 15 and reaches tracking 63,488 DC updates after reset or a restart in
the gateway build and 253,952 in the telemetry build.

The unique word and header repeat in every frame and do not average to zero.
Their mean, m = (1/N) sum(s_k) over the unique word and header symbols s_k of
a frame of N symbols (the data and pilots average to zero), is a line at DC.
At a carrier offset inside the DC loop's notch the line falls on the
converter's offset, so the DC loop removes it with the offset however slow
the loop is, and every symbol is left off its point by m. This limits the
noiseless MER to about ``-20 log10 abs(m)`` at every rate, once the DC loop
has converged. The reset unique word (``abs(sum(s_k))`` = 4.47) with a header
codeword of weight 12 gives 38.7 dB at 256 data symbols and 53.7 dB at 2,048.
A shorter data field or a less balanced unique word or header codeword gives
less, and the shifts cannot change it. The mean of the IQ statistics of these symbols depends on the
carrier phase, so the IQ loops also settle with a small bias, which falls as
the share of data symbols grows.

Loop noise and the noiseless MER
--------------------------------

The AGC statistic of a root-raised-cosine PSK signal carries almost no power
at low frequency, because the energy of the pulse train over many symbols is
that of the symbols. The AGC gain of a noiseless QPSK signal (roll-off 0.20,
2.4 samples per symbol, ``agc_shift`` 4) therefore varies by less than
-78 dB of the signal power. The in-band loop of the matched filter sees the
raised-cosine output, which lacks this property, and varies by -60 to -68 dB
within 4-frame windows at shift 4 and below -71 dB at shift 8. Neither
limits the noiseless MER. With both gains frozen after lock, the noiseless
MER keeps the same level and the same spread over windows.

The DC and IQ loops do limit it. Their estimates take up the biases that
the unique word and header give them (Loop gains) and keep moving long after
the gear reaches tracking, because the time constants at the reset shifts
are 2^22 / L vectors for the DC loop and about 2^35 / (L m) vectors for the
IQ loops (m as above). At an input of 512 LSB RMS this is 0.7 ms and 1.3 ms
at 16 lanes, and 2.9 ms and 5.2 ms at 4 lanes. Over the windows of the table
below they cost up to 1.6 dB (gateway) and 0.4 to 2.3 dB (telemetry) of
the 16-frame MER against the same runs with both corrections overridden to
zero. Larger tracking shifts do not help, because the biases stay the same
and the gear spends longer at its faster shifts. With both tracking shifts
at 15 the gateway's 4-frame windows measure 47.02 to 49.44 dB. Only the
overrides remove the loss, so a converter whose offset and imbalance are
known can be run with the gear to acquire them and both loops frozen once
tracking is reached.

The table gives the noiseless MER of QPSK at roll-off 0.20 with frames of
2,048 data symbols, unique word 32 and no pilots, at 2.4 Gbaud (gateway) and
600 Mbaud (telemetry), over 60 consecutive windows of 4 frames that begin
about 10 frames after lock, and over the 15 windows of 16 frames that they
form (``ctrl_impair`` with ``+esn0=100 +mer_windows=60``, run by hand).

============================================  ===============  ===============  ===============  ===============
Front end                                     gateway, 4       gateway, 16      telemetry, 4     telemetry, 16
============================================  ===============  ===============  ===============  ===============
reset                                         47.37 to 50.00   47.73 to 49.53   47.12 to 50.49   48.09 to 50.16
DC and IQ overridden to zero                  47.62 to 50.55   48.46 to 49.92   49.10 to 51.41   49.99 to 50.90
as above, both gains frozen after lock        47.80 to 50.81   48.20 to 50.29   48.80 to 51.57   50.19 to 51.24
============================================  ===============  ===============  ===============  ===============

The spread that remains with the front end out of the loop (about 3 dB over
4 frames and 1 to 2 dB over 16 frames) comes from later units, whose input
is then a fixed linear function of the converter samples. The noiseless MER
targets are therefore judged over at least 16 frames (about 35,000 data
symbols), and a run that compares two MER figures of the same signal needs a
bound wider than the spread of its window.

Gear
----

The gear sets s_dc and s_iq from a step number n and a tracking flag, which
are 0 after reset. While the flag is clear,

- ``s_dc = min(dc_acq_shift + n, dc_shift)``
- ``s_iq = min(iq_acq_shift + n, iq_shift)``

and while it is set, s_dc is ``dc_shift`` and s_iq is ``iq_shift``, which are
the tracking shifts. The gear counts the updates of the DC loop, that is the
cycles in which a DC statistic is ready and the loops are not held by a fade,
and step n ends with its ``2^(gear_dwell + n)``-th update. Every step lasts
twice as long as the one before, as does the loop's time constant. A ladder
of equal steps would leave the wander of an early step frozen into a slow
loop, which would then take its own long time constant to remove it.

The step number, the 30-bit count and the tracking flag change at most once
per clock, by the first rule that applies:

1. While ``gear_restart`` or ``i_restart`` is set, all three are cleared.
2. When the flag is clear, ``dc_acq_shift + n >= dc_shift`` and
   ``iq_acq_shift + n >= iq_shift``, the flag is set.
3. In a counted update while the flag is clear, a count of
   ``2^(gear_dwell + n) - 1`` or more is cleared and n is incremented, and
   any other count is incremented.
4. Otherwise all three hold.

n never passes 15, because an acquisition shift plus 15 reaches any tracking
shift.

``i_restart`` is the ``start`` pulse of the dropout watchdog, so the gear
restarts by itself after every dropout, because the input may come back from
another converter or with another offset. Software restarts it with
``gear_restart`` when the converter or its DC offset changes without a
dropout, and the loops run at their acquisition shifts while the bit is set.
The gear does not restart after a fade, because the loops hold through it and
the offset and imbalance belong to the converter, not to the signal. A shift
field takes effect in the cycle in which it is seen. Once tracking, the gear stays there until a restart, so software can
change the tracking shifts at any time and they act at once. Acquisition
shifts at or above the tracking shifts make the gear track from the first
clock after reset or restart.

The reset values suit a converter with a small offset and imbalance, since
the estimates start from zero. The gear then reaches tracking 30,720 vectors
(85 us) after reset in the gateway build and 122,880 vectors (341 us) in the
telemetry build, the same number of samples, and each step lasts an eighth of
the DC loop's time constant at that step. Software that must acquire a large
converter offset or imbalance sets smaller acquisition shifts (for example 6
and 2) and a ``gear_dwell`` near the time constant of the first step, which is
``2^(8 + dc_acq_shift) / L`` vectors for the DC loop.

Register fields
---------------

Software writes these fields through the register file. The reset values
below give DC and IQ loops that start from no correction at shift 10 and
step down to their tracking shifts, and an AGC that starts at unity gain.

==================  =====  =====================================================  ======
Field               Width  Meaning                                                Reset
==================  =====  =====================================================  ======
``dc_freeze``       1      hold both DC accumulators                              0
``dc_override``     1      load ``dc_re`` and ``dc_im`` into the accumulators     0
``dc_shift``        4      DC loop tracking shift                                 14
``dc_re``           16 s   I-rail DC override, full scale 2^15                    0
``dc_im``           16 s   Q-rail DC override, full scale 2^15                    0
``iq_freeze``       1      hold both IQ accumulators                              0
``iq_override``     1      load ``iq_gain`` and ``iq_phase``                      0
``iq_shift``        4      IQ loop tracking shift                                 12
``iq_gain``         16 s   g override, fraction 2^-15                             0
``iq_phase``        16 s   p override, fraction 2^-15                             0
``agc_freeze``      1      hold the AGC accumulator                               0
``agc_override``    1      load ``agc_gain``                                      0
``agc_shift``       4      AGC loop gain shift                                    4
``agc_gain``        16 u   AGC override gain, 4,096 is unity                      4,096
``agc_target``      16 u   wanted output power, units of 2^7 LSB^2                2,048
``dc_acq_shift``    4      DC loop shift at gear step 0                           10
``iq_acq_shift``    4      IQ loop shift at gear step 0                           10
``gear_dwell``      4      gear step 0 lasts 2^gear_dwell DC updates              11, 13
``gear_restart``    1      hold the gear at step 0                                0
==================  =====  =====================================================  ======

Status and events
-----------------

========================  ==========================================================  ======
Field                     Meaning                                                     Reset
========================  ==========================================================  ======
``o_stat.dc_re``          ``top`` of the I-rail DC accumulator (d of the I rail)      0
``o_stat.dc_im``          ``top`` of the Q-rail DC accumulator (d of the Q rail)      0
``o_stat.iq_gain``        ``top`` of the IQ gain accumulator (g)                      0
``o_stat.iq_phase``       ``top`` of the IQ phase accumulator (p)                     0
``o_stat.agc_gain``       ``top`` of the AGC accumulator (a)                          4,096
``o_stat.gear_step``      gear step n                                                 0
``o_stat.gear_tracking``  the gear is tracking                                        0
``o_stat.dc_shift``       s_dc in use                                                 10
``o_stat.iq_shift``       s_iq in use                                                 10
``o_evt.dc_sat``          samples of a vector whose u clamped on either rail          0
``o_evt.iq_sat``          samples of a vector whose v_q clamped                       0
``o_evt.agc_sat``         samples of a vector whose y clamped on either rail          0
``o_evt.loop_sat``        one-clock pulse, an accumulator clamped                     0
========================  ==========================================================  ======

The status fields follow the accumulators and the gear with no delay, and the
shifts in use follow the shift fields in the same cycle. The accumulators
reset to zero, except the AGC accumulator, which resets to 2^28 (unity
gain). For the vector presented in cycle c, ``dc_sat`` is presented in cycle
c + 2, ``iq_sat`` in cycle c + 5 and ``agc_sat`` in cycle c + 7, and the
counts are zero in every cycle that carries no vector. A sample counts once
however many of its rails clamp, so each count is at most L. ``loop_sat`` is
high in every cycle that holds a value from a clamped update, so a loop
pinned at its limit pulses once per update, and several loops clamping in
the same clock give one pulse.

Corner cases
------------

A vector with gaps before or after it is processed in the same way, because
the loops advance only on valid vectors and the statistic of each vector
reaches its accumulator a fixed number of clocks later. Releasing an override
continues from the override value. Freezing a loop leaves its last correction
applied. A change of ``agc_target`` or of a shift takes effect at the next
accumulator update.
