Word compactor (rdm_compact)
============================

rdm_compact turns the variable number of interpolants per vector into words of
``WORD_SYMS`` (8) symbols. It pairs each on-time interpolant with the
mid-symbol interpolant that follows it, which may arrive in the next vector, and
appends the completed symbols to an elastic buffer. A word leaves the buffer as
soon as it holds 8 symbols. There is no backpressure.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - format
     - meaning
   * - ``i_dropout``
     - in
     - ``dropout_t``
     - dropout watchdog, ``start`` begins a flush
   * - ``i_valid``
     - in
     - 1 bit
     - the interpolants of one vector are on the inputs
   * - ``i_count``
     - in
     - 0 to ``LANES``
     - number of interpolants
   * - ``i_parity``
     - in
     - 1 bit
     - kind of ``i_pts[0]`` (0 on-time, 1 mid-symbol)
   * - ``i_pts[j]``
     - in
     - ``sym_t``
     - interpolant ``j`` in time order, valid for ``j`` < ``i_count``
   * - ``i_freq``
     - in
     - ``FREQ_W`` bits
     - frequency tag of the vector
   * - ``o_valid``
     - out
     - 1 bit
     - a word is on ``o_pts`` and ``o_freq``
   * - ``o_pts``
     - out
     - ``WORD_PTS`` x ``sym_t``
     - the word
   * - ``o_freq``
     - out
     - ``FREQ_W`` bits
     - tag of the vector that held the on-time point of symbol 0

Pairing
-------

Interpolants alternate between on-time and mid-symbol points. Point ``j`` of a
vector is on-time when ``i_parity`` XOR bit 0 of ``j`` is 0. The unit holds at
most one pending on-time point with the frequency tag of its vector. The points
of a valid vector are taken in order:

* An on-time point becomes the pending point. A point that was already pending
  is discarded.
* A mid-symbol point completes a symbol with the pending point, which is then
  cleared. The symbol's tag is the pending point's tag. A mid-symbol point with
  no pending point is discarded.

A vector with no points changes nothing. In a continuous stream neither discard
happens, because the kinds alternate across vector boundaries. They occur only
on the first vector after reset and where the controller has broken the
alternation (after a dropout), and they are not counted.

A vector of ``LANES`` points completes at most ``LANES`` / 2 symbols.

Words
-----

The completed symbols of a vector are appended to the buffer in order. If the
buffer then holds 8 or more symbols, the first 8 leave as one word. The buffer
holds at most 7 symbols between clocks, so at most 15 are present while a
vector is appended, the buffer is sized for 16 symbols, and at most one word
is ready in any clock. An assertion checks that the 16 symbols are never
exceeded.

.. list-table::
   :header-rows: 1

   * - build
     - ``WORD_PTS``
     - ``o_pts[2s]``
     - ``o_pts[2s+1]``
   * - gateway
     - 16
     - on-time point of symbol ``s``
     - mid-symbol point of symbol ``s``

.. list-table::
   :header-rows: 1

   * - build
     - ``WORD_PTS``
     - ``o_pts[s]``
   * - telemetry
     - 8
     - on-time point of symbol ``s``

Symbol 0 is the oldest. The telemetry build pairs symbols exactly as the
gateway build does and drops the mid-symbol point when the symbol enters the
buffer, so both builds output the same symbols.

Symbols stay in the buffer until 8 have gathered. The buffer is not flushed on
ordinary gaps in the input, so the last symbols before a short gap leave with
the first symbols after it.

Flush after a dropout
---------------------

Every unit downstream advances only on valid words, so the words of the last
frames before a dropout would stay in the delay lines of the chain until the
input returns. The compactor therefore pushes them out. ``i_dropout.start``
clears the pending on-time point, so no symbol pairs across the gap, and starts
a flush. In every clock of the flush in which ``i_valid`` is low, one word
leaves:

* a word of the first 8 buffered symbols, if 8 or more are buffered (this
  happens only when the start meets a vector still in the pairing stage),
* otherwise, if any symbols are buffered, a partial word of them, followed by
  zero points (0 + j0) in the remaining symbol positions, which empties the
  buffer,
* otherwise a zero word, all of whose points are zero.

The flush ends after ``FLUSH_WORDS`` (256) zero words, or at the first clock in
which ``i_valid`` is high, which is then handled as usual. A new start restarts
the flush and its count. The padding points and zero words carry no tag of their
own. They reach the synchronizer as ordinary symbols while it is in search after
the dropout, so they are tagged ``FLD_NONE`` there. ``o_freq`` of a partial word
is the tag of its symbol 0, and a zero word leaves ``o_freq`` unchanged.

With ``start`` sampled on edge t, the flush is active in the clock after edge t
and its first word is on the output after edge t+1, 2 clocks after the clock of
the start, as a vector's word is. The flushed words then follow one per clock.

Latency and reset
-----------------

A word is output 2 clocks after the clock in which ``i_valid`` carried the
vector that completed its eighth symbol. The input is not registered before
the pairing logic, which takes one clock, and the buffer update and the output
register take the second.

Reset clears the pending point, empties the buffer, ends any flush and holds
``o_valid`` at 0.
The symbol data in the buffer and the output registers are not reset, and
``o_pts`` and ``o_freq`` are undefined while ``o_valid`` is low.
