Decimator
=========

The decimator (``rdm_decim``) lowers the sample rate by 2^k, k = 0 to 5,
with a cascade of five identical halfband stages of which the first k are in
use. Each stage filters and keeps every second sample. A gearbox after the
last stage in use packs its samples into L-sample vectors, so the unit passes
on vectors in the same format as it takes them, valid on one clock in 2^k on
average. The decimation is chosen so that the samples per symbol after the
decimator lie between 2.4 and 4.8.

Stage n takes L / 2^(n-1) samples per valid and gives half as many, and its
hardware is sized for that rate. A stage that would take fewer than one
sample per valid takes one sample per valid and gives one output on every
second valid. The hardware therefore computes 8, 4, 2, 1 and 1 outputs in
stages 1 to 5 of the gateway build (L = 16) and 2, 1, 1, 1 and 1 in the
telemetry build (L = 4). Stages that are not in use receive no valid and do
not toggle.

Ports
-----

===============  =========  ======================================================
Port             Direction  Use
===============  =========  ======================================================
``i_cfg``        in         ``decim_cfg_t``, ``stages`` is k (0 to 5)
``i_flush``      in         one-clock pulse, empties every stage and the gearbox
``i_valid``      in         input vector valid
``i_vec``        in         L input samples, sample 0 oldest
``o_valid``      out        output vector valid
``o_vec``        out        L decimated samples, sample 0 oldest
``o_evt``        out        ``decim_evt_t``, saturation count
===============  =========  ======================================================

``o_vec`` is undefined while ``o_valid`` is low. The unit has no
backpressure and accepts a vector on any clock.

Notation
--------

Values are two's-complement integers. ``floor`` rounds toward minus
infinity, ``sat_12(v)`` clamps v to [-2048, 2047], and a value changed by
the clamp is saturated. A cycle is the one in which a value is presented on
a port or held by a register. Both rails of a complex sample are processed
alike and independently.

Halfband filter
---------------

Every stage uses the same 19-tap halfband filter. Its center tap is 1/2,
the taps at even distance from the center are zero, and the taps at odd
distance 2j - 1 from the center (j = 1 to 5) are G_j / 2^16 on both sides.

====  ==========
j     G_j
====  ==========
1     20,246
2     -5,299
3     1,907
4     -580
5     110
====  ==========

The coefficients come from ``scripts/halfband.py`` (Parks-McClellan design
in SciPy, rounded to 16 fraction bits), which writes
``rtl/rdm_decim_coef_pkg.sv``. G_1 is adjusted after rounding so that the
G_j sum to 2^14, which makes the DC gain exactly one.

With sps at least 2.4 and a roll-off of at most 0.35, the signal after the
decimator lies within 1.35 / (2 x 2.4) = 0.28125 of the output rate. Each
stage therefore has its passband up to 0.140625 of its own input rate, and
its stopband, which folds onto that passband, starts at 0.359375. A stage
that is followed by further stages keeps a narrower band and sees less
aliasing still. The design values of the quantized filter are given below.

=======================================  ==========
Quantity                                 Design
=======================================  ==========
passband ripple, 0 to 0.140625           0.0027 dB
stopband attenuation, 0.359375 to 0.5    71.2 dB
sum of absolute taps                     1.359
=======================================  ==========

Stage arithmetic
----------------

Let x[i] be the input samples of a stage, numbered from 0 after the last
flush or reset, with x[i] = 0 for i < 0. The stage output y[m], m = 0, 1,
2 and so on, is

``y[m] = sat_12(floor((2^15 x[2m-8] + S + 2^15) / 2^16))``

with ``S = sum over j = 1..5 of G_j (x[2m-8+2j-1] + x[2m-8-2j+1])``.

The sum is exact before the rounding, so the order of the additions does not
matter. y[m] uses the inputs up to x[2m+1] and is computed as soon as that
sample is in. Each saturated y[m] (on either rail, counted once) adds one to
the saturation count.

Cascade and gearbox
-------------------

The input samples of stage 1 are the samples of the valid input vectors in
order, sample 0 of a vector first. The input of stage n is the output of
stage n - 1. With k = 0 the output samples are the input samples, and with
k from 1 to 5 they are the outputs of stage k. The gearbox groups the output
samples in fours (L = 4) or sixteens (L = 16) from the first one after the
flush or reset, and each group is one output vector, oldest sample at lane 0.
So output vector w holds samples wL to wL + L - 1 of the output sequence.

Output sample s of the cascade depends on the input samples up to index
2^k (s + 1) - 1, so an output vector is complete once the input vector that
holds input sample 2^k (s + 1) - 1 has been taken, where s is the newest
sample of that output vector.

Latency
-------

Each stage is a pipeline of six clocks (pre-adds of the symmetric pairs,
constant multiplies, three adder levels, rounding and clamp), and the
gearbox adds one. The output vector is presented a fixed number of clocks
after the input vector that completes it, whatever the pattern of valids.

====  ===========================  ===========================
k     Decimation                   Latency in clocks
====  ===========================  ===========================
0     1                            1
1     2                            7
2     4                            13
3     8                            19
4     16                           25
5     32                           31
====  ===========================  ===========================

In general the latency is 6k + 1 clocks.

Saturation events
-----------------

``o_evt.sat`` in cycle c + 1 is the number of saturated samples among the
outputs that the stages present in cycle c. Stage n presents the outputs
computed from its input of cycle t in cycle t + 6, and stage 1 takes its
input in the cycle in which the vector is presented on ``i_vec``. The count
is at most 16 in the gateway build and 6 in the telemetry build, and zero in
a cycle after one in which no stage presented an output.

Flush and change of decimation
------------------------------

The unit flushes in every cycle in which ``i_flush`` is high or
``i_cfg.stages`` differs from its value in the cycle before. A reset cycle
counts as a cycle before, so the first cycle after reset flushes only if the
value changes in it. A flush in cycle c discards the vector presented on
``i_vec`` in cycle c, every stage output and every gearbox sample not yet
presented on ``o_vec``, and clears the history of every stage to zero. The
vector presented on ``o_vec`` in cycle c is kept, and the vectors after it
come only from input vectors presented after cycle c, with the sample
numbering of every stage restarted at zero. A flush does not stop the
saturation count of outputs that the stages present in cycle c itself.
The value of k in use after the flush is ``i_cfg.stages`` of cycle c.

Every cycle with ``i_rst_n`` low is a flush cycle. The vector presented on
``o_vec`` in the first reset cycle is therefore kept, and ``o_valid`` is low
from the second reset cycle until a vector completes after reset. The
saturation count of outputs presented in a reset cycle is dropped, so
``o_evt.sat`` is zero from the cycle after the first reset cycle. A vector
presented in the first cycle after reset is taken.

A change of decimation needs a flush anyway, because the samples in the
stages belong to the old rate. The automatic flush on a change of
``i_cfg.stages`` makes the result independent of the exact cycle in which
``i_flush`` and the new configuration arrive. After the flush, the first
output vector carries the response of the filters to a zero history, and
2^k L input samples pass before a first output vector is complete.

Register field
--------------

=============  =====  ===================================================  =====
Field          Width  Meaning                                              Reset
=============  =====  ===================================================  =====
``stages``     3      k, number of halfband stages in use, 0 to 5          0
=============  =====  ===================================================  =====

Values 6 and 7 are refused by the register file. The unit asserts that
they never reach it and uses 5 in their place.

Verification
------------

The unit testbench (``dv/unit/decim``, ``make test-decim``) compares every
output vector, its cycle and every saturation count bit for bit with a model
written from this chapter, in both builds at once. The runs are listed below.

=================  ==============================================================
Run                Stimulus
=================  ==============================================================
``bitexact_k0-5``  one k each, random samples up to full scale, valid every clock
``valid``          every k, valid densities of 100, 70, 50 and 15 %, bursts, gaps
``flush``          random flushes, changes of k with and without ``i_flush``, a
                   vector in the flush cycle
``reset``          reset in mid-traffic at every k, a vector in the first cycle
                   after reset
``sat``            full-scale square waves at every k, at least one saturation
``tones``          complex tones on the RTL, passband gain and alias rejection
``random``         as ``flush`` with 20,000 actions (``runs_long``)
=================  ==============================================================

The ``tones`` run sends a tone of amplitude 1,500 LSB and measures the output
at its own or its aliased frequency over 512 (passband) or 256 (alias)
output samples, after the response to the zero history. Passband tones are
at nine frequencies from -0.28125 to 0.28125 of the output rate. Alias tones
are placed at every input frequency that folds onto -0.28125, 0.0703125 and
0.28125 of the output rate, which is 3 (2^k - 1) tones for each k. The run
fails below 60 dB of rejection, above 0.05 dB of ripple or below a passband
gain of 0.99. Both builds give the same figures.

====  ====================  =================  ===============
k     Passband gain         Passband ripple    Alias rejection
====  ====================  =================  ===============
1     0.99978 to 1.00003    0.0021 dB          73.5 dB
2     0.99968 to 1.00000    0.0028 dB          80.7 dB
3     0.99941 to 1.00000    0.0051 dB          75.7 dB
4     0.99936 to 1.00000    0.0056 dB          72.6 dB
5     0.99958 to 1.00000    0.0037 dB          71.6 dB
====  ====================  =================  ===============

Each stage rounds its output to 12 bits and adds noise of 1/12 LSB^2 per
rail at its own output rate, so a weak signal at k = 5 sees five such
roundings.
