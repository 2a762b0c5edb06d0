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
2      ``rdm_derot``           vectors                             derotated vectors with frequency tag
3      ``rdm_mfilt``           vectors                             matched-filtered vectors
4      ``rdm_ictl``            vector valids, loop correction      instants placed per vector
5      ``rdm_interp``          vectors, placements                 up to L interpolants per vector
6      ``rdm_ted``             interpolants                        loop correction
7      ``rdm_compact``         interpolants                        words of 8 symbols
8      ``rdm_demap_sync``      words                               words with per-symbol field tags
9      ``rdm_carrier_ff``      tagged words                        phase-corrected words
10     ``rdm_demap``           final soft symbols                  LLR beats and soft-symbol beats
11     ``rdm_obuf``            beats                               AXI4-Stream
=====  ======================  ==================================  ====================================

``rdm_regs`` sits beside the chain. It owns the APB slave, the shadow and active
configuration, the counters and the interrupt. Configuration reaches each unit as
a packed structure from ``rdm_pkg``, and events (saturations, drops, lock changes)
come back as one-clock pulses or per-clock counts, which ``rdm_regs`` adds into
saturating counters.

The decimator, the frequency-locked loop, the equalizer, the tracking section of
the carrier recovery, the APSK and 8PSK demappers, the capture buffer, the dropout
watchdog and the frame-boundary commit scheduling are part of the architecture but
not of this release. The README lists them.

Rules for parts not yet built
-----------------------------

The following rules belong to units that are not in this release. They are
fixed here so that the units built now stay compatible with them.

Dropout
   Input valid low for longer than a programmed number of clocks is a dropout.
   The pending vector is discarded, the loops hold their integrators, and filler
   words are pushed through the chain until it is empty, so that frames already
   received whole still leave normally. Only the frame being received is tagged
   as aborted. The output buffer drops it if it was not admitted, and otherwise
   completes it up to its reserved beat count with zero LLRs, ``tlast`` and the
   abort flag.

Equalizer adaptation
   The equalizer adapts only while timing lock and frame lock hold. On the loss
   of either it reloads the centre-tap start and returns to CMA. After
   convergence the unique word is checked at its tagged position on the
   equalizer output, and a mismatch restarts the adaptation, because CMA is blind
   to a delay of whole T/2 positions.

Rate switch inside a vector
   A committed rate change takes effect at one instant. The vector that holds it
   is placed with a two-part prefix, the old step up to the switching instant
   and the new step after it. This part is built in ``rdm_ictl``.

Timing slip after admission
   A slip is found at the next unique word, when the damaged frame may already
   be streaming out. The synchronizer sets ``aborted`` on that frame's last data
   symbol, and the output buffer closes an admitted frame with the abort flag on
   its last beat. This part is built.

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

.. include:: units/derot.rst

.. include:: units/mfilt.rst

.. include:: units/ictl.rst

.. include:: units/interp.rst

.. include:: units/ted.rst

.. include:: units/compact.rst

.. include:: units/sync.rst

.. include:: units/carrier.rst

.. include:: units/demap.rst

.. include:: units/obuf.rst
