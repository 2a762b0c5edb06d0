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
   * - ``o_flush[s]``
     - out
     - ``WORD_SYMS`` bits
     - symbol ``s`` of the word is a flush symbol (padding or zero word)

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
starts a flush and ends the pairing of the pending on-time point, so no symbol
pairs across the gap. When ``i_valid`` is low in the clock of the start and an
on-time point is pending, that point becomes a symbol of its own with a zero
mid-symbol point (0 + j0) and is appended to the buffer as a vector's symbols
are. This keeps the symbols equal in number to the on-time instants, because
the point has an instant number in ``rdm_ictl``. With ``i_valid`` high in the
clock of the start, the vector is paired as usual and the on-time point it
leaves pending is discarded. The mid-symbol point that follows the gap finds
no pending point and is discarded by the pairing rules.

In every clock of the flush in which ``i_valid`` is low, one word leaves:

* a word of the first 8 buffered symbols, if 8 or more are buffered (this
  happens only when the start meets a vector still in the pairing stage),
* otherwise, if any symbols are buffered, a partial word of them, followed by
  padding symbols whose points are zero in the remaining symbol positions,
  which empties the buffer,
* otherwise a zero word of 8 padding symbols.

The flush ends after ``FLUSH_WORDS`` (320) zero words, or at the first clock in
which ``i_valid`` is high, which is then handled as usual. A new start restarts
the flush and its count. ``o_flush[s]`` is 1 for every padding symbol and 0 for
every symbol taken from the buffer, including the symbol made of a pending
point, and it is 0 while ``o_valid`` is low. Padding symbols occupy the last
positions of a word, so a word holds its buffered symbols in positions 0 to
n - 1 and padding in positions n to 7. Downstream units leave flagged symbols
out of their symbol counts, because they have no instant in ``rdm_ictl``.
``o_freq`` of a partial word is the tag of its symbol 0, and a zero word leaves
``o_freq`` unchanged.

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
``o_valid`` and ``o_flush`` at 0.
The symbol data in the buffer and the output registers are not reset, and
``o_pts`` and ``o_freq`` are undefined while ``o_valid`` is low.

Verification
------------

``dv/unit/compact`` checks every output word against a model of the pairing
and flush rules above, in both builds (``_gw`` runs with 16 lanes, ``_tm``
runs with 4 lanes).

============  ================================================================
Run           Content
============  ================================================================
``random``    random vector sizes and gaps, every word and its cycle
``full``      mostly full vectors
``breaks``    broken on-time/mid-symbol alternation, discards
``flush``     60 dropouts with short and long gaps: partial words, zero words,
              ``o_flush`` of every symbol, pending points made into symbols,
              and the k-th symbol without a flush flag holds instant 2k
``reset``     reset with symbols held or a flush running, then a vector in the
              first clock after reset
============  ================================================================
