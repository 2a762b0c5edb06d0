Dropout watchdog (rdm_dropout)
==============================

The dropout watchdog watches the sample input valid of the block. When the
valid has been low for more than a programmed number of clocks, it reports a
dropout, and every unit that holds state across samples reacts to it so that
nothing is interpolated, detected or framed across the gap. The watchdog is
one counter and two flags.

Ports
-----

=================  =========  ================================================
Port               Direction  Use
=================  =========  ================================================
``i_limit``        in         clocks of low valid tolerated, unsigned 16 bits,
                              from ``ictl_cfg.dropout_limit``, 0 disables
``i_valid``        in         sample input valid of the block
``o_dropout``      out        ``dropout_t``: ``start`` and ``active``
=================  =========  ================================================

Behaviour
---------

The unit counts the consecutive cycles in which ``i_valid`` is low. The count
saturates at 2^17 - 1 and is cleared by every cycle with ``i_valid`` high. Let
cycle t be a cycle with ``i_valid`` low in which the count, including cycle t,
first exceeds ``i_limit``. Then ``o_dropout.start`` is high in cycle t + 1 for
one clock, and ``o_dropout.active`` is high from cycle t + 1 up to and
including the first cycle with ``i_valid`` high, and low from the cycle after.
With ``i_limit`` = N, a gap of N cycles is therefore no dropout and a gap of
N + 1 cycles is.

The watchdog is armed by the first cycle with ``i_valid`` high after reset
and after each dropout, so a gap before the input has started, or a second
report for the same gap, is never made. ``i_limit`` is read in every cycle.
A limit lowered below the length of a gap in progress reports that gap in the
next cycle, and a limit of 0 never reports. Reset clears the count, the armed
flag and both outputs.

The limit must exceed the latency from the sample input to ``rdm_demap_sync``
(about 100 clocks at decimation 2^5) and the longest regular gap of the input,
so that no sample from before the gap is still in the chain when the units
react. The reset value of the register (4,096) meets this.

Reactions
---------

====================  ==============================================================
Unit                  Reaction
====================  ==============================================================
``rdm_ictl``          In every cycle with ``active`` high the held vector is
                      discarded and no vector is placed. The first vector after the
                      gap is held, and the second places it with no instants. The
                      discarded vector, the time lost in the gap and the empty
                      placement still advance tau and the parity, so the symbol
                      timing carries over the gap.
``rdm_ted``           While ``active`` is high an update leaves the integrator
                      unchanged and sets the proportional value to 0, as with
                      ``hold``, and ``start`` sets the proportional value to 0 at
                      once. ``active`` clears the carried interpolants (F = 0), so
                      no symbol error spans the gap.
``rdm_demap_sync``    ``start`` cuts every frame in progress (see the synchronizer
                      chapter), returns the state to search and pulses
                      ``lock_loss`` if the state was lock. No frame is searched for
                      while ``active`` is high. A loss of lock at the cut is marked
                      on the first word received after it (``o_loss_mark``).
``rdm_compact``       Emits its partial word and then flush words, see its chapter.
``rdm_carrier``       The loop leaves tracking and starts its recheck when the marked
                      word reaches the unit's inputs, and the mark is passed on with
                      that word at the output of the feedforward section.
``rdm_eq``            Frame lock is held from ``start`` until the word after the
                      marked word reaches the unit, and the restart is made there,
                      so the marked word is filtered with the old taps.
====================  ==============================================================

The frames that were received whole before the gap leave the synchronizer
whole, pushed out by the compactor's flush words. They are still in the
synchronizer's output delay and in the carrier's delay line at the cut, so the
carrier loop and the equalizer treat them with the state they were received
under, and none of them is marked for the recheck. The frame that the gap
crosses leaves with ``eof`` and ``aborted`` on its last symbol before the cut,
so the output buffer completes it with the abort flag or drops it.

Assertions
----------

``start`` implies ``active``, ``start`` never lasts two cycles, ``active``
ends in the cycle after ``i_valid`` is high, and ``start`` follows a cycle
with ``i_valid`` low.

Verification
------------

The dropout reactions of the synchronizer are run by the ``dropout_*`` runs of
``dv/unit/sync``, those of the controller by the ``dropout`` run of
``dv/unit/ictl``, and the integrator hold by the ``dropout_tm`` and
``dropout_gw`` runs of ``dv/unit/loop``. These runs drive ``dropout_t``
directly. The ``watchdog`` run of ``dv/unit/commit`` checks the watchdog
itself in every cycle: no report before the first valid, gaps of N and N + 1
clocks at limits 10 and 1, a long gap, limit 0, and a reset in the middle of
a gap followed by a gap in the first clock after reset.

At the top level the ``ctrl_dropout_sweep_*`` runs of the gateway build take
one noiseless 16APSK segment at 2.4 Gbaud (unique word 64, 1,608 data symbols,
no pilots) through one dropout of 1,055 to 1,070 clocks at symbol 1,589 of a
frame, dropouts of 1,061 and 1,064 clocks at five other positions, one in
32APSK and one at 600 Mbaud, with the unit models compared at every boundary.
Every frame delivered after re-acquisition must match its transmitted frame
with no bit error, or carry the abort flag.

The ``ctrl_dropout_inflight`` runs stop the input for 6,000 clocks, with
``DROPOUT`` at its reset value and frames of 579 symbols, so that several
frames received whole are in the synchronizer's output delay and the carrier's
line at the cut. The telemetry run is noiseless QPSK stopped at symbol 24 of a
frame. The gateway run is noiseless 32APSK through an echo of 0.2 at one
symbol, with the equalizer in decision-directed adaptation before the gap, and
stopped at symbol 48. Every frame received whole must leave matched, without a
bit error and without the abort flag, and the testbench checks that each mark
is made on the first word received after the cut as it leaves the synchronizer
and the feedforward section. ``ctrl_dropout_inflight_uw24`` stops the gateway
run at symbol 24. The last frame received whole then ends 5 symbols before the
cut, so its last two symbols travel in the marked word, the compactor's partial
word of 7 symbols. ``ctrl_dropout_inflight_uw21`` stops it at symbol 21, where
that frame ends in the padding of the first flush word and leaves with the
abort flag (synchronizer chapter, Dropout and cut).
``ctrl_dropout_inflight_near`` runs at 1,200 Mbaud and stops at symbol 12,
where 3 real symbols follow that frame, so the equalizer's taps reach the
padding and the frame also leaves aborted. ``ctrl_dropout_inflight_sweep_14_20``
stops the run at every symbol from 14 to 20 in turn, and the last frame before
each stop must leave clean or aborted, never with bit errors and no abort flag.
