Rouen-DEMOD architecture
========================

Rouen-DEMOD is a parallel satellite downlink demodulator on one clock, ``i_clk``,
near 360 MHz. Every unit handles one vector of L complex samples per clock, where
L is 16 in the gateway build and 4 in the telemetry build. Up to the output
buffer the chain is a free-running pipeline. Each stage passes a vector or a word
with a valid bit, nothing inside the chain can stall, and the only backpressure
in the block is the AXI4-Stream ``tready`` at the output buffers.

This document specifies the arithmetic of every unit from the fixed-point formats
up, so that a bit-exact model can be written without reading the RTL. The ports,
the interface timing and the register map are in the interface specification.

Builds
------

Both builds share every RTL file. ``rdm_gateway`` and ``rdm_telemetry`` are thin
wrappers around ``rdm_top`` that set the build parameters from ``rdm_pkg``.

========================  ==========  ============
parameter                 gateway     telemetry
========================  ==========  ============
``LANES`` (L)             16          4
samples per second        5.76 G      1.44 G
highest symbol rate       2.4 Gbaud   600 Mbaud
points per word           16 (T/2)    8 (T)
equalizer                 yes         no
APSK demapper             yes         no
soft-symbol stream        no          yes
========================  ==========  ============

Data path
---------

=====  ======================  ==================================  ====================================
order  unit                    works on                            passes on
=====  ======================  ==================================  ====================================
1      ``rdm_front``           L input samples per clock           L corrected samples
2      ``rdm_decim``           vectors                             vectors at the programmed decimation
3      ``rdm_derot``           vectors, FLL steering               derotated vectors with frequency tag
4      ``rdm_mfilt``           vectors                             matched-filtered vectors
5      ``rdm_ictl``            vector valids, loop correction      instants placed per vector
6      ``rdm_interp``          vectors, placements                 up to L interpolants per vector
7      ``rdm_ted``             interpolants                        loop correction
8      ``rdm_compact``         interpolants                        words of 8 symbols
9      ``rdm_demap_sync``      words                               words with per-symbol field tags
10     ``rdm_carrier``         tagged words                        FLL steering, phase-corrected words
11     ``rdm_eq`` (gateway)    T/2 words from the feedforward      8 equalized symbols per word
12     ``rdm_carrier``         (tracking section) symbols          final soft symbols
13     ``rdm_demap``           final soft symbols                  LLR beats and soft-symbol beats
14     ``rdm_obuf``            beats                               AXI4-Stream
=====  ======================  ==================================  ====================================

``rdm_carrier`` holds the feedforward section, the frequency-locked loop and the
tracking section. In the gateway the equalizer sits between the feedforward and
tracking sections and takes the tracking phase back for its decision-directed
error. In the telemetry build the tracking section follows the feedforward
section directly.

``rdm_regs`` sits beside the chain. It owns the APB slave, the shadow and active
configuration, the counters, the interrupt and the capture buffer. Configuration
reaches each unit as a packed structure from ``rdm_pkg``, and events
(saturations, drops, lock changes, slips) come back as one-clock pulses or
per-clock counts, which ``rdm_regs`` adds into saturating counters. Two more
units sit beside the chain. ``rdm_commit`` schedules every commit of the shadow
configuration at a frame boundary, and ``rdm_dropout`` watches the input valid.

Chain-wide rules
----------------

Each rule below involves several units. The unit chapters give the arithmetic.

Dropout
   Input valid low for longer than a programmed number of clocks is a dropout.
   The pending vector is discarded, the loops hold their integrators, and flagged
   filler words are pushed through the chain until it is empty, so that frames
   already received whole still leave normally. Only the frame being received is
   tagged as aborted. The output buffer drops it if it was not admitted, and
   otherwise completes it up to its reserved beat count with zero LLRs, ``tlast``
   and the abort flag. The synchronizer marks the loss of frame lock on the first
   word received after the cut, and the carrier loop reacts to it when that word
   reaches it. That word can still carry the last symbols of a frame received
   whole, so the equalizer restarts with the word after it. The carrier loop
   holds only from the marked word, and keeps estimating over the words ahead of
   it. The frames received whole before the gap are therefore processed with the
   state they were received under.

Equalizer adaptation
   The equalizer adapts only while timing lock and frame lock hold. On the loss
   of either it reloads the centre-tap start and returns to CMA, with the word
   that follows the first word received after the loss, which the synchronizer
   marks. After
   convergence the unique word is checked at its tagged position on the
   equalizer output, and a mismatch restarts the adaptation, because CMA is blind
   to a delay of whole T/2 positions.

Rate switch inside a vector
   A committed rate change takes effect at one instant. The vector that holds it
   is placed with a two-part prefix, the old step up to the switching instant
   and the new step after it.

Slip after admission
   A timing slip or a carrier cycle slip is found at the next unique word, when
   the damaged frame may already be streaming out. That frame's last data symbol
   carries ``aborted``, and the output buffer closes an admitted frame with the
   abort flag on its last beat, or drops one that was not admitted.

Loud input
   While the level average of the front end's or the matched filter's output
   is more than four times its target, the output clips. Every word that
   reaches the synchronizer in that time is marked, the mark travels with the
   word through the synchronizer's output delay, and the carrier recovery
   closes every frame that holds a symbol of a marked word as aborted.

Number formats
--------------

Samples are two's complement. A width written as ``s12`` is a signed 12-bit
integer, and ``u2.32`` is an unsigned number with 2 integer and 32 fraction bits.
Each unit states its output format, and every narrowing is either a
round-and-saturate whose saturations are counted, or provably lossless.

=================  =====================  ===================================
name               width                  use
=================  =====================  ===================================
``SMP_W``          12 per rail            samples up to the matched filter
``SYM_W``          16 per rail            interpolants, words, soft symbols
``LLR_W``          6                      output LLRs
``MU_W``           16                     interpolation fraction
``STEP_W``         34 (u2.32)             half-symbol step H
``CORR_W``         34 (s2.32)             timing-loop correction
``FREQ_W``         32                     derotator frequency, cycles/sample
=================  =====================  ===================================

A vector is L consecutive samples with one valid bit. Sample 0 is the oldest. A
word is 8 consecutive symbols. In the gateway a word holds 16 points, the on-time
point of symbol s at index 2s and the mid-symbol point after it at 2s + 1. In the
telemetry build a word holds the 8 on-time points.

Timing loop
-----------

The timing loop is ``rdm_ictl``, ``rdm_interp`` and ``rdm_ted``. It updates once
per valid vector. Its latencies are fixed in clocks and do not depend on the
valid pattern, the strobe count or the rate.

=======================================================  ======================
path                                                     clocks
=======================================================  ======================
controller placement register to interpolant out         ``INTERP_LAT`` (10)
interpolant in to loop correction out                    9
loop correction to the next placement register           3
loop delay D_T, ``LOOP_DELAY``                           22
=======================================================  ======================

The values are constants in ``rdm_pkg``, where ``LOOP_DELAY`` is
1 + ``INTERP_LAT`` + ``TED_LAT`` and ``TED_LAT`` (11) covers the detector and the
controller's step stages. The loop analysis that depends on them is
in the detector chapter.

Clock and reset
---------------

There is one clock and one synchronous active-low reset, ``i_rst_n``. APB runs on
the same clock, so there is no clock crossing. Control state is reset and data
registers are not. During reset the APB slave holds PREADY low, the AXI4-Stream
masters hold ``tvalid`` low, and input samples are ignored. After reset every
register holds its documented reset value.

RAMs sit behind the one-port wrapper ``rdm_ram_1p``, which has a one-clock read
latency, its own simulation model, and a mapping to the ASAP7 ``fakeram`` macros
for synthesis.

.. include:: units/frame.rst

.. include:: units/front.rst

.. include:: units/decim.rst

.. include:: units/derot.rst

.. include:: units/mfilt.rst

.. include:: units/ictl.rst

.. include:: units/interp.rst

.. include:: units/ted.rst

.. include:: units/compact.rst

.. include:: units/sync.rst

.. include:: units/carrier.rst

.. include:: units/eq.rst

.. include:: units/track.rst

.. include:: units/demap.rst

.. include:: units/obuf.rst

.. include:: units/commit.rst

.. include:: units/dropout.rst
