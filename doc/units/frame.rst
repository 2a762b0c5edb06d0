Frame format
============

A frame is a unique word, a header and a data field with optional pilot
blocks. Frames follow one another without gaps, so the first unique-word
symbol of the next frame directly follows the last data symbol of the
current one. The format is programmed through ``frame_cfg_t``, and every
symbol count below is in symbols at the output of the timing loop.

Symbol index
------------

The symbol index k counts from 0 at the first unique-word symbol of a frame
and runs through the header, the data symbols and the pilot symbols without
restarting.

.. list-table:: Frame layout
   :header-rows: 1

   * - Field
     - Symbols
     - Index k
     - Modulation
   * - Unique word
     - L_uw = ``uw_len`` (16 to 64)
     - 0 to L_uw - 1
     - pi/2-BPSK
   * - Header
     - 96
     - L_uw to L_uw + 95
     - pi/2-BPSK
   * - Data and pilots
     - N + 32 * floor((N - 1) / P) when pilots are on, N otherwise
     - from L_uw + 96
     - QPSK data, fixed pilot symbols

N is ``data_len`` (1 to 2,048). The frame length in symbols is
L_uw + 96 + N plus the pilot symbols.

pi/2-BPSK mapping
-----------------

The unique word and the header carry one bit b_k per symbol. Symbol k is

   s_k = (1 - 2 b_k) * exp(j*pi/4) * j^(k mod 2)

with unit magnitude. An even-indexed symbol with b_k = 0 is therefore
(1 + j)/sqrt(2), and an odd-indexed symbol with b_k = 0 is (-1 + j)/sqrt(2).
The index k is the frame index above, so the header continues the
alternation of the unique word.

Unique word
-----------

Bit b_k of the unique word is ``uw[k]`` for k = 0 to L_uw - 1. Bit 0 is sent
first. Bits of ``uw`` at and above L_uw are not sent.

Header
------

The header carries 12 information bits h[11:0].

.. list-table:: Header fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - h[1:0]
     - modulation
     - ``mod_e`` (0 QPSK, 1 8PSK, 2 16APSK, 3 32APSK)
   * - h[2]
     - pilot_en
     - pilot blocks present
   * - h[7:3]
     - pilot_code
     - pilot spacing P = 32 * (pilot_code + 1) data symbols
   * - h[11:8]
     - spare
     - sent as zero, and a header with a spare bit set does not match

The bits are encoded with the systematic extended Golay (24,12) code. The
codeword c[23:0] is

   c[11:0] = h[11:0],  c[12 + i] = XOR over j of (h[j] AND B[j][i]),  i = 0 to 11

with the 12 x 12 matrix B below (row j, column i). The generator matrix is
G = [I | B], and the code has minimum distance 8. B is symmetric and
B * B = I over GF(2), which the decoder relies on.

.. code-block:: text

   row j   B[j][0] ... B[j][11]   row as hex, bit i = B[j][i]
     0     1 1 0 1 1 1 0 0 0 1 0 1     a3b
     1     1 0 1 1 1 0 0 0 1 0 1 1     d1d
     2     0 1 1 1 0 0 0 1 0 1 1 1     e8e
     3     1 1 1 0 0 0 1 0 1 1 0 1     b47
     4     1 1 0 0 0 1 0 1 1 0 1 1     da3
     5     1 0 0 0 1 0 1 1 0 1 1 1     ed1
     6     0 0 0 1 0 1 1 0 1 1 1 1     f68
     7     0 0 1 0 1 1 0 1 1 1 0 1     bb4
     8     0 1 0 1 1 0 1 1 1 0 0 1     9da
     9     1 0 1 1 0 1 1 1 0 0 0 1     8ed
    10     0 1 1 0 1 1 1 0 0 0 1 1     c76
    11     1 1 1 1 1 1 1 1 1 1 1 0     7ff

Code bits are sent in the order c[0], c[1], ... c[23]. Each code bit is
repeated on 4 consecutive symbols, so header symbol m (m = 0 to 95, frame
index k = L_uw + m) carries b_k = c[m / 4] with integer division, mapped with
the pi/2-BPSK rule above.

Data and pilots
---------------

Data symbols are QPSK with Gray mapping. The bits (b0, b1) of a symbol, b0
sent first, give

   ((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2)

When pilots are on, a block of 32 pilot symbols follows every
P = 32 * (pilot_code + 1) data symbols. No pilot block follows the last data
symbol of a frame, so a frame holds floor((N - 1) / P) pilot blocks. Pilot
symbol i of every block (i = 0 to 31) is

   p_i = exp(j*(pi/4 + q_i*pi/2))

with q = 0, 1, 3, 2, 2, 0, 1, 3, 1, 3, 2, 0, 3, 2, 0, 1, 2, 3, 1, 0, 0, 2,
3, 1, 3, 1, 0, 2, 1, 0, 2, 3, so q = 0 is (1 + j)/sqrt(2), 1 is
(-1 + j)/sqrt(2), 2 is (-1 - j)/sqrt(2) and 3 is (1 - j)/sqrt(2). Every block
carries each of the four points 8 times, so its mean is zero. The modulation and the pilot settings of a frame come from the
committed configuration of its bank, and the header repeats them.

Symbol tags
-----------

The frame synchronizer attaches a ``sym_tag_t`` to every symbol, and the
tags travel with the words to the output buffer.

.. list-table:: Tag fields
   :header-rows: 1

   * - Field
     - Meaning
   * - field
     - ``FLD_UW``, ``FLD_HDR``, ``FLD_PILOT`` or ``FLD_DATA`` inside a frame,
       ``FLD_DROP`` for a data symbol of a dropped frame, ``FLD_NONE``
       outside a frame and during search
   * - sof
     - first unique-word symbol of a frame
   * - eof
     - last data symbol of a frame, also set on a dropped frame, or the last
       symbol before a cut (see aborted)
   * - aborted
     - set with eof on a frame that was passed as data but was damaged by a
       timing slip found at the next unique word, and with eof on the last
       symbol before a dropout or commit cut, whatever its field (the output
       buffer closes the frame with the abort flag, or drops it if it was not
       yet admitted)
   * - frame_id
     - frame count modulo 16, the same on every symbol of a frame
   * - bank
     - configuration bank latched for the frame at its start
   * - hdr_known
     - 1 on the 96 header symbols of a frame whose header decoded and matched, else 0
   * - hdr_bit
     - on those symbols, the re-encoded code bit b_k of the symbol (c[m / 4]
       of the decoded codeword for header symbol m), else 0

Pilot, unique-word and header symbols of a dropped frame keep their own
field, so the carrier recovery can still use them as references. A pilot
block that does not end before the last symbol of its frame is the
exception, in accepted and dropped frames alike. This happens when the next
frame starts early or a cut ends the frame inside the block. Its symbols are
tagged as data (``FLD_DATA`` or ``FLD_DROP``, as the other data symbols of
the frame), because the carrier recovery finds the end of a pilot block by
counting its ``FLD_PILOT`` symbols, and a block of fewer than 32 would
never end.

Beats
-----

Each word also carries ``beats`` (``BEATS_W`` bits). It is non-zero only on
the word that holds the first data symbol of an accepted frame, and then
gives the number of words that hold at least one data symbol of that frame,
which is the number of output beats of the frame. A dropped frame gives no
beats. With a the lane of the first data symbol (0 to 7), T the number of
data and pilot symbols and n_p the number of pilot blocks,

   beats = floor((a + T - 1) / 8) + 1 - n_p * w_p

where w_p is 4 when a = 0 and 3 otherwise. Every pilot block of a frame
starts in lane a, because P + 32 is a multiple of 8.

Word layout
-----------

A word holds 8 symbols, symbol 0 the oldest. Gateway words (``WORD_PTS`` 16)
hold ``pts[2s]``, the on-time point of symbol s, and ``pts[2s+1]``, the
mid-symbol point that follows it. Telemetry words (``WORD_PTS`` 8) hold
``pts[s]``, the on-time point of symbol s. Tags are indexed by symbol, so
``tags[s]`` belongs to symbol s in both builds.
