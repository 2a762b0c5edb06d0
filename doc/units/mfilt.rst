Matched filter and in-band gain
===============================

The matched filter (``rdm_mfilt``) is a 49-tap symmetric FIR with
programmable coefficients, run on every lane of each vector with its history
carried across vectors. Each pair of taps that share a coefficient is added
before the multiply, so a lane and rail need 25 general multiplies. The
filter is followed by the in-band gain control, a slow loop on the output
power that holds it at ``agc_target`` whatever part of the wideband power the
wanted signal is. The unit takes at most one vector of L samples per clock,
has no backpressure and has a fixed latency of 10 clocks. The frequency tag
travels with its vector.

Ports
-----

=================  =========  =====================================================
Port               Direction  Use
=================  =========  =====================================================
``i_cfg``          in         ``mfilt_cfg_t``, coefficients and gain-loop controls
``i_valid``        in         input vector valid
``i_vec``          in         L input samples, sample 0 oldest
``i_freq``         in         frequency tag of the input vector
``o_valid``        out        output vector valid, 10 clocks after ``i_valid``
``o_vec``          out        L filtered samples
``o_freq``         out        ``i_freq`` of the same vector
``o_stat``         out        ``mfilt_stat_t``, the gain in use
``o_fade``         out        the last output vector was a fade (level)
``o_fade_hold``    out        ``o_fade`` while the gain loop runs (level)
``o_loud``         out        the output level is loud (level)
``o_low``          out        the output level is low (level)
``o_evt``          out        ``mfilt_evt_t``
=================  =========  =====================================================

``o_vec`` and ``o_freq`` are undefined while ``o_valid`` is low. Notation is
as in the front-end section.

Coefficients
------------

``coef[i]`` is signed with 15 fraction bits (16,384 is one half) and has the
width of its tap, from 10 bits at the outer pairs to 15 bits at the centre (the
register map gives the width and range of each tap). The widths hold every
root-raised-cosine set for roll-off 0.05 to 0.35 at 2.4 to 4.8 samples per
symbol, both the least-squares designs of the testbench and plain truncated
pulses scaled to unit gain on the symbol peak, so each multiplier is only as
wide as its tap needs. The register file rejects a value outside its tap's
range. The unit reads only the low bits of each field of ``i_cfg.coef``, so the
bits above a tap's width must repeat its sign bit, which an assertion checks.
The impulse response is h[i] = h[48 - i] = ``coef[i]`` for i = 0 to 24, so
``coef[24]`` is the centre tap and ``coef[0]`` the outermost pair. The
coefficients come committed from the register file and are read in cycle
c + 1 for the vector presented in cycle c, so a vector is filtered with one
set.

Filter
------

Number the valid input samples x[n] from the first after reset, with lane l
of valid vector v at n = vL + l. Samples before the first are zero, so the
first output vectors after reset see a zero history rather than old data.
For every n,

``s[n] = sum_{i=0}^{23} coef[i] (x[n - i] + x[n - 48 + i]) + coef[24] x[n - 24]``

is exact on each rail (at most 30 bits signed). The filter output is

``z[n] = sat_16(floor((s[n] + 2^12) / 2^13))``

with 13 fraction bits relative to the input full scale, so z = 2^13 is a
full-scale sample and the headroom is 12 dB. Output vector v holds lanes
n = vL to vL + L - 1, and the filter's group delay of 24 samples is part of
the response, not of the latency. The history advances only on valid
vectors, so gaps between vectors change nothing.

Each lane registers its pair sums and then its products, and sums the
products in two stages, the first over groups of seven terms. The sum then
waits three clocks, because the timing loop's delay budget counts the lane at
seven clocks. The tap sums are exact in the adder trees (31 bits after the
first stage) and are kept at 33 bits.

In-band gain
------------

The output is ``y = sat_12(floor((g z + 2^13) / 2^14))`` on each rail, where
g is the gain (16-bit unsigned with 12 fraction bits, 4,096 is unity) read
in cycle c + 8 for the vector presented in cycle c. y is ``o_vec``.

g is ``top`` of a 32-bit unsigned accumulator that follows the same rules as
the front end's AGC: override loads ``agc_gain`` into bits 31 to 16, freeze
holds, and on the statistic of a valid output vector

``E = L 2^7 agc_target - sum(y_i^2 + y_q^2)`` over the L lanes, exact,

``acc = clamp(acc + floor(E 2^(-agc_shift)), 0, 2^32 - 1)``,

with a clamp pulsing ``loop_sat``. For the vector presented on ``o_vec`` in
cycle c_o, ``agc_target`` is read in cycle c_o + 2 + log2 L, the shift in
cycle c_o + 3 + log2 L, and the new accumulator value is held from cycle
c_o + 4 + log2 L (c + 14 + log2 L counted from the input). ``agc_target`` is
the wanted mean power per complex sample in units of 2^7 LSB^2 of the 12-bit
output. Override and freeze act in the cycle in which they are seen. The
accumulator resets to 2^28 (unity gain). The loop gains and the stability
limit are those of the front end's AGC with the same delay.

The fade flag, the settled flag and the hold count follow the rules of the
front end's AGC (front-end chapter, Input level and fade) with T =
``agc_target``. The loop settles once its level average is within 12 dB of
the target. A faint vector of a settled loop is a fade and leaves the
accumulator unchanged, and the flag clears on a vector within 12 dB of the
target or after 2^13 clocks. ``o_fade`` is the fade flag, which takes the
decision on the vector presented on ``o_vec`` in cycle c_o from cycle
c_o + 3 + log2 L, and is 0 after reset. It holds the
timing loop's integrator (see the detector chapter), because a faded vector
gives the detector nothing but noise to integrate.

The level average and the loud and low flags follow the front-end chapter's
rules (Level flags). ``o_low`` is set while the average of the outputs is more
than 6 dB below the target and ``o_loud`` is set from the cycle after the
average exceeds four times the target, both while ``agc_override`` and
``agc_freeze`` are clear. ``o_loud`` also holds the timing loop. A fade
longer than the 2^13-clock hold winds the in-band gain up towards its limit,
and a detector whose gain grows with the square of the level would, at the
signal's return, run the loop at many times its programmed bandwidth and
carry it far from the symbol rate. The loop holds until the gain has brought
the level back within 6 dB of the target.

``o_fade_hold``, ``o_loud`` and ``o_low``, with the front end's ``o_loud``,
form ``level_steady`` (front-end chapter,
Level flags). While it is clear, the words that reach the frame synchronizer
are marked, and the carrier recovery closes their frames (carrier recovery
chapter, Frames received at a loud level). A fade hold on a signal that is
still there, after a level step down that leaves its vectors faint, is
covered in this way, because the timing drifts while the hold lasts.

Timing
------

=====================================  =====================================
Event                                  Cycle, for a vector presented in c
=====================================  =====================================
history updated                        c
coefficients read                      c + 1
g read                                 c + 8
``o_evt.out_sat``                      c + 9
``o_valid``, ``o_vec``, ``o_freq``     c + 10
``o_evt.gain_sat``                     c + 11
gain accumulator update held from      c + 14 + log2 L
=====================================  =====================================

Register fields
---------------

=================  ======  =====================================================  ======
Field              Width   Meaning                                                Reset
=================  ======  =====================================================  ======
``coef[i]``        by tap  tap i and 48 - i, signed, 15 fraction bits             0
``agc_freeze``     1       hold the gain accumulator                              0
``agc_override``   1       load ``agc_gain``                                      0
``agc_shift``      4       gain loop shift                                        4
``agc_gain``       16 u    override gain, 4,096 is unity                          4,096
``agc_target``     16 u    wanted output power, units of 2^7 LSB^2                2,048
=================  ======  =====================================================  ======

With all coefficients zero after reset the filter outputs zero. The loop has
not settled, so no vector is a fade, ``o_fade`` stays 0 and the gain winds up
to its limit. Once coefficients are written and a signal arrives, the gain
comes down to the target.

Status and events
-----------------

==================  ==============================================================  ======
Field               Meaning                                                         Reset
==================  ==============================================================  ======
``o_stat.gain``     ``top`` of the gain accumulator (g)                             4,096
``o_evt.out_sat``   samples of a vector whose z clamped on either rail              0
``o_evt.gain_sat``  samples of a vector whose y clamped on either rail              0
``o_evt.loop_sat``  one-clock pulse, the gain accumulator clamped                   0
==================  ==============================================================  ======

The counts are zero in every cycle that carries no vector. A sample counts
once however many of its rails clamp.
