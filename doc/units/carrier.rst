Carrier recovery, feedforward section (rdm_carrier_ff)
=======================================================

The feedforward section estimates the carrier phase from the known symbols of
every frame and removes it from every point of the tagged words that the frame
synchronizer delivers. The unique word and each pilot block are reduced to one
complex reference. A vectoring CORDIC gives its angle and magnitude. The words
wait in a fixed-delay line of ``DELAY_WORDS`` (160) words, so the reference on
the right-hand side of every data segment exists before the segment leaves. On
the way out each symbol gets a phase on the straight line through the
references around it, and a rotation CORDIC turns both points of the symbol
(the on-time point and, in the gateway, the mid-symbol point) by minus that
phase. The same references give an amplitude estimate, which scales the points
to a programmed level because the telemetry build has no equalizer.

The unit has no feedback loop. The frequency-locked loop and the tracking loop
are not part of this release.

The unit is built from the following files. The delay line is one
``rdm_ram_1p`` of 80 rows of two words, 1,280 bits wide in the gateway and 768
bits in the telemetry build (points, tags, beats, and per symbol its line and
entry).

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``rdm_carrier_ff``
     - delay line, table read, symbol phases, scaling, rotation, output
   * - ``rdm_carrier_tag``
     - tag analysis, known-symbol removal, block sums, line of each symbol
   * - ``rdm_carrier_ref``
     - vectoring CORDIC, unwrapping, slopes, unique-word slope filter, gains,
       reference table, status
   * - ``rdm_carrier_cordic``
     - CORDIC in vectoring or rotation mode
   * - ``rdm_carrier_recip``
     - reciprocal by a linear seed and two Newton steps
   * - ``rdm_carrier_slope``
     - phase change times reciprocal distance
   * - ``rdm_carrier_pkg``
     - widths, the line and table-entry types

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - format
     - meaning
   * - ``i_cfg``
     - in
     - ``carrier_cfg_t``
     - ``ff_enable``, ``amp_enable``, ``amp_target``
   * - ``i_frame_cfg``
     - in
     - 2 x ``frame_cfg_t``
     - configuration banks, selected per symbol by its ``bank`` tag
   * - ``i_valid``
     - in
     - 1 bit
     - a word is on the inputs, at most one per clock
   * - ``i_pts``
     - in
     - ``WORD_PTS`` x ``sym_t``
     - the points of 8 symbols, symbol 0 oldest
   * - ``i_freq``
     - in
     - ``FREQ_W`` bits
     - derotator frequency tag (not used)
   * - ``i_tags``
     - in
     - 8 x ``sym_tag_t``
     - per-symbol tags
   * - ``i_beats``
     - in
     - ``BEATS_W`` bits
     - beat count of the word
   * - ``o_valid``
     - out
     - 1 bit
     - a word is on the outputs
   * - ``o_pts``
     - out
     - ``WORD_PTS`` x ``sym_t``
     - derotated and scaled points
   * - ``o_tags``, ``o_beats``
     - out
     - as the inputs
     - passed along unchanged
   * - ``o_stat``
     - out
     - ``carrier_stat_t``
     - phase and amplitude of the last reference
   * - ``o_evt``
     - out
     - ``carrier_evt_t``
     - saturation count and missing reference, per clock

Delay and latency
-----------------

Word ``n`` is the ``n``-th word accepted since reset (``n`` = 0 first) and
``t(n)`` the clock in which it is on the inputs. Word ``n`` leaves in clock
``t(n + DELAY_WORDS) + OUT_LAT`` with ``OUT_LAT`` = 27, so the delay is fixed
in words and not in clocks. The first ``DELAY_WORDS`` words accepted after
reset produce no output. Words still in the line when the input stops stay
there until more words arrive. ``o_tags`` and ``o_beats`` leave with the points
of their own word.

The delay line is sized for the longest wait of a data symbol for its
right-hand reference. The first data symbol of a segment waits for the last
symbol of the next reference block, which lies at most ``P_max + 63`` = 1,087
symbols later (a last segment of ``P_max`` = 1,024 data symbols followed by a
unique word of 64 symbols). A middle segment needs only ``P_max + 31``. With up
to 7 symbols of word alignment the block end lies at most 136 words after the
word of that data symbol. The reference reaches the table ``REF_LAT`` = 28
clocks after the word that ends its block is on the inputs, and the output
reads the table 4 clocks after the input of the word that releases it. At the
top rate of one word per clock this needs ``DELAY_WORDS`` >= 136 + 28 - 4 = 160
words, which is also a whole number of rows (80). At lower word rates more
clocks pass per word, so the margin only grows.

Each word accepted goes through 2 clocks of tag analysis before it enters the
line. A word entering the line at an even index reads the row of two words that
leaves, and a word at an odd index writes the row of itself and its
predecessor, so the one-port RAM sees at most one access per clock.

Symbol positions
----------------

The unit counts symbols from reset. Symbol ``j`` of word ``n`` has position
``a = (8 n + j) mod 2^16``. The frame position ``k`` restarts at 0 on a symbol
tagged ``sof`` and counts up from there (it saturates at 127, which is beyond
any unique word). The pilot index counts ``FLD_PILOT`` symbols modulo 32 and
restarts at 0 in every word that holds a ``sof``. The configuration of a symbol
is ``i_frame_cfg[tag.bank]``.

Frame starts
------------

A symbol tagged ``sof`` starts a frame at its position ``a_s``. Its length
follows the configuration of the bank in the ``sof`` symbol's tag, sampled
when that word is accepted:

``L = uw_len + 96 + data_len + B``

where ``B = 32 floor(((data_len - 1) mod 2^12 >> 5) / (pilot_code + 1))``
when ``pilot_en`` is 1 and 0 otherwise, which is the flywheel's frame length
for ``data_len`` from 1 to 2,048. The quotient is formed by a restoring
division of 7 steps, and ``L`` is kept modulo ``2^16``.

A frame is in step when the frame before it started at ``a_p`` with length
``L_p`` and ``a_s = (a_p + L_p) mod 2^16``. The first frame after reset is not
in step. A frame that the synchronizer cut short at the next search peak, or
that lost its last symbol to a timing slip, puts the next frame out of step,
and so does any frame start that the flywheel did not place. A frame dropped
for its header keeps its full length, so the frame after it stays in step. A
``FLD_NONE`` symbol between the two starts does not change the comparison,
because the chain of references is already broken there. Because every frame
is at least 113 symbols long, a frame start that comes within 8 clocks of the
previous one is not in step, and the unit decides it so without waiting for
the division.

Reference blocks
----------------

A block is the unique word of a frame or one pilot block. A symbol belongs to a
block when its field is ``FLD_UW`` or ``FLD_PILOT``. It ends the block when it
is a unique-word symbol with ``k = uw_len - 1`` or a pilot with pilot index 31.
The block length ``len`` is ``uw_len`` or 32.

Each known symbol is removed with adds only. With ``y`` the on-time point
(``i_pts[2j]`` in the gateway, ``i_pts[j]`` in the telemetry build) the unit
forms ``u = y.re + y.im`` and ``v = y.im - y.re``, which is ``y (1 - j)``. A
pilot gives ``z = (u, v)``. A unique-word symbol gives ``z = (v, -u)`` when
``k`` is odd and ``(u, v)`` when ``k`` is even, negated when ``uw[k]`` is 1.
``z`` is 18-bit signed and is exact. It equals ``sqrt(2) y conj(s_k)`` for the
known symbol ``s_k`` of the frame format.

The block sum ``S`` accumulates ``z`` of the block's symbols in 24-bit signed
arithmetic, which cannot overflow for 64 symbols. The accumulator restarts at
zero after a block end and at every ``sof``. A symbol that ends a block emits
one reference with:

- the sum ``S``,
- the centre ``c = (2 a_e - len + 1) mod 2^16`` in half-symbols, where ``a_e``
  is the position of the ending symbol,
- its kind (unique word or pilot), and
- ``linked``, which is 1 unless a ``FLD_NONE`` symbol came after the previous
  reference's ending symbol and before this one, or this is the first reference
  after reset, and
- for a unique word, whether its frame is in step.

References are numbered ``g`` = 0, 1, 2 and so on in order and kept in a table
of 32 entries indexed by ``g mod 32``.

Vectoring CORDIC
----------------

The reference angle and magnitude come from 14 CORDIC iterations on
``(x, y) = S``. Angles inside the CORDIC are 18-bit in units of ``2^-18``
cycle and wrap modulo one cycle. The table ``atan_i = round(atan(2^-i) 2^18 /
(2 pi))`` for ``i`` = 0 to 13 is 32768, 19344, 10221, 5188, 2604, 1303, 652, 326,
163, 81, 41, 20, 10, 5.

#. Pre-rotation: when ``x < 0`` the vector is negated and ``z = 2^17``,
   otherwise ``z = 0``. ``x`` and ``y`` are held in 27-bit signed registers.
#. Iteration ``i``: when ``y >= 0``, ``x += y >>> i``, ``y -= x >>> i`` and
   ``z += atan_i``, otherwise ``x -= y >>> i``, ``y += x >>> i`` and
   ``z -= atan_i``. Both updates use the values before the iteration, and
   ``>>>`` is an arithmetic shift (floor).
#. Output: the phase ``phi = ((z + 2) >> 2) mod 2^16`` in units of ``2^-16``
   cycle, and the magnitude ``M = x`` (27-bit, not negative), which is
   ``K |S|`` with ``K`` = 1.646760.

Phase format and unwrapping
---------------------------

A phase is 16 bits in units of ``2^-16`` cycle. The status phase is the same
value read as signed. The step from reference ``g - 1`` to ``g`` is
``d_g = (phi_g - phi_{g-1}) mod 2^16`` read as signed, so it lies in
``[-2^15, 2^15)``. This is the wrap rule, and linear interpolation is correct
while the true phase change between two references is under half a cycle.

The unit also keeps ``U``, the sum of the steps since the last unique word, in
22-bit signed arithmetic (at most 64 steps, so it cannot overflow). A
unique-word reference is chained to the previous unique word when it and every
reference between the two are linked and its frame is in step. ``D_uw = U +
d_g`` is then the unwrapped phase change between the two unique words, which
are exactly one frame length apart. ``U`` restarts at zero after every unique-word reference and at an
unlinked reference.

Reciprocal
----------

Divisions are multiplications by a reciprocal from ``rdm_carrier_recip``. For
an unsigned input ``v`` >= 1 it takes the bit length ``n`` of ``v`` and the
mantissa ``m = v 2^(16 - n)`` (a left shift, or a right shift that truncates),
so ``2^15 <= m < 2^16``. With all values unsigned and shifts truncating:

#. ``r0 = 46261 - ((30840 m) >> 16)``
#. ``r1 = (r0 (32768 - ((m r0) >> 16))) >> 14``
#. ``r2 = (r1 (32768 - ((m r1) >> 16))) >> 14``

Every result is kept to 16 bits, which the ranges allow. ``r2`` is
``2^30 / m`` to within about ``2^-14`` relative, so
``1/v = r2 2^(-14 - n)``. The constants are ``48/17`` and ``32/17`` in 2.14
format. The unit takes one input per clock and has a latency of 9 clocks.

Slopes
------

A slope ``sigma`` is a signed 32-bit number in units of ``2^-32`` cycle per
half-symbol. For a phase change ``D`` (16 or 22-bit signed) over a distance
``L`` half-symbols (``L = (c_b - c_a) mod 2^16``), with ``r2`` and ``n`` the
reciprocal of ``L``:

``sigma = (D r2) >>> (n - 2)``

The product is exact (38 bits), the shift is arithmetic, and the low 32 bits
are kept. Two slopes are
formed for every reference ``g``:

- the step slope ``s_g`` from ``d_g`` over the distance from reference
  ``g - 1``, valid when ``g`` is linked, and
- for a unique-word reference, the unique-word slope ``w_g`` from ``D_uw`` over
  the distance from the previous unique word, valid when the two are chained
  as above.

A single unique-word slope carries the phase noise of two short blocks and is
extrapolated over a whole frame, so the unit filters it across frames. With
``f`` the filtered slope of the previous unique word, a unique-word reference
whose ``w_g`` is valid forms

``f_g = (f + ((w_g - f) >>> 3)) mod 2^32`` read as signed

where the difference is exact (33-bit) and ``>>>`` is an arithmetic shift.
When the filter is empty, ``f_g = w_g``. Either way ``f_g`` then replaces
``f``. A unique-word reference whose ``w_g`` is not valid empties the filter,
and so does reset. Pilot references leave it unchanged. A step of the carrier
frequency settles in the unique-word slope with a time constant of about 8
frames. Only chained unique words enter the filter, so the unique words of
frames that the synchronizer started at false search peaks before lock never
reach it, while a frame dropped in lock for its header keeps the chain and the
filter state.

Each table entry holds the anchor ``phi_g`` and ``c_g``, a backward slope and a
forward slope, each with a valid bit, and a gain. The backward slope of a pilot
reference is ``s_g`` and of a unique-word reference ``f_g``, valid when
``w_g`` is valid. The forward slope
of entry ``g - 1`` is ``s_g``, written when reference ``g`` is formed. Writing
entry ``g`` clears its forward valid bit. The valid bits reset to 0.

Line of each symbol
-------------------

Every symbol is given a line, which is an entry ``e`` and a choice of slope.
With ``b`` the number of references ended before the symbol (within its word the
ending symbol itself does not count):

.. list-table::
   :header-rows: 1

   * - field
     - entry
     - slope
   * - ``FLD_UW``, ``FLD_PILOT``
     - ``b`` (the reference its block forms)
     - backward
   * - ``FLD_HDR``
     - ``b - 1`` (the frame's unique word)
     - backward
   * - ``FLD_DATA``, ``FLD_DROP`` with ``pilot_en``
     - ``b - 1``
     - forward
   * - ``FLD_DATA``, ``FLD_DROP`` without ``pilot_en``
     - ``b - 1`` (the frame's unique word)
     - backward
   * - ``FLD_NONE``
     - none
     - the last phase

So data between two references is interpolated between them, and data of a
frame without pilots is extrapolated from its unique word with the filtered
unique-word slope. Header and reference symbols follow the line
that ends at their own reference. When the chosen slope is not valid the slope
0 is used, so the phase holds at the anchor. The ``ref_miss`` event is set on an
output word that holds a ``FLD_DATA`` symbol for which this happened. It
happens on the first frame without pilots after reset, after a ``FLD_NONE``
gap or after a frame start out of step, and on a segment whose right-hand
reference never came because the frame after it was not tagged.

Interpolation
-------------

For symbol position ``a`` the offset from the anchor is
``t = (2 a - c_e) mod 2^16`` read as 16-bit signed, in half-symbols. The
on-time phase and the mid-symbol phase are

``P = (sigma t + 2^15) mod 2^32``

``theta = (phi_e + (P >> 16)) mod 2^16``

``theta_mid = (phi_e + (((P + sigma) mod 2^32) >> 16)) mod 2^16``

which rounds ``sigma t`` and ``sigma (t + 1)`` half up to 16 bits.

A ``FLD_NONE`` symbol uses ``theta``, ``theta_mid`` and the gain of the last
symbol before it that was not ``FLD_NONE`` (across words). After reset these
are 0, 0 and the unity gain. When ``ff_enable`` is 0 the phases are 0 and the
gain is the unity gain for every symbol, and the held values are still updated
as above.

Amplitude normalization
-----------------------

The gain ``G`` is unsigned 16-bit in 4.12 format. It multiplies the point before
the rotation CORDIC, so it includes ``1/K``. The unity gain is
``G_1 = round(2^12 / K) = 2487``.

For every reference the unit forms, with the reciprocal ``r2``, ``n`` of ``M``:

#. ``q = (len 23170) >> 6``, which is ``len sqrt(2) 2^8`` truncated
#. ``w = (q r2) >> 14``
#. ``p = amp_target w``
#. ``G = p >> (n - 3)``, or ``p << (3 - n)`` when ``n < 3``

``G`` above 65535, or ``M = 0``, gives 65535 and counts one saturation in
``rot_sat`` in the clock of the table write. The vectoring gain ``K`` in ``M``
cancels the gain of the rotation CORDIC, so a point leaves with
``|y| amp_target / (2 A)``, where ``A = |S| / (sqrt(2) len)`` is the mean
amplitude of the known symbols. ``amp_target`` is therefore the wanted symbol
magnitude in units of half an output LSB. The reset value 8,192 gives a
magnitude of 4,096, the unit constellation amplitude of the demapper, and
the largest value gives the largest magnitude that the 16-bit rails hold. A symbol uses the gain of its entry when ``amp_enable`` is
1 and ``G_1`` otherwise. ``amp_enable`` and ``ff_enable`` are sampled when the
word reads the table. ``amp_target`` is sampled 22 clocks after the word that
ends the block is on the inputs, when the reference angle leaves the CORDIC.

The status amplitude is ``A`` in point units. With ``r2``, ``n`` the reciprocal
of ``len`` and ``m``, ``n`` of ``M``: ``a1 = (m r2) >> 14``,
``a2 = (a1 28141) >> 16`` (28141 is ``2^16 / (K sqrt(2))``), then ``A = a2``
shifted left by ``n_M - 16 - n_len`` (right when negative), clamped at 65535.
The status phase and amplitude reset to 0. The phase changes in the clock after
a reference reaches the table, and the amplitude 7 clocks later, when its gain
is written.

Rotation and output rounding
----------------------------

Each point ``y`` (both rails, signed 16-bit) of a symbol is processed as follows:

#. Scale: ``v = (y G + 2^11) >>> 12``, saturated to 18-bit signed.
#. Angle: ``alpha = (-theta) mod 2^16`` for the on-time point and
   ``(-theta_mid) mod 2^16`` for the mid-symbol point.
#. Quadrant: ``q = ((alpha + 2^13) >> 14) mod 4`` and
   ``z = ((alpha - q 2^14) mod 2^16)`` read as signed and shifted left by 2, so
   ``|z| <= 2^15`` in units of ``2^-18`` cycle. The point is turned by ``q``
   quarter turns: ``(x, y)``, ``(-y, x)``, ``(-x, -y)`` or ``(y, -x)`` for
   ``q`` = 0, 1, 2, 3, and both rails are shifted left by 2 into 22-bit signed
   registers.
#. Iteration ``i`` = 0 to 13: when ``z >= 0``, ``x -= y >>> i``, ``y += x >>> i``
   and ``z -= atan_i``, otherwise ``x += y >>> i``, ``y -= x >>> i`` and
   ``z += atan_i``.
#. Output: ``(x + 2) >>> 2`` and ``(y + 2) >>> 2``, saturated to 16-bit signed.

A rail counts once in ``rot_sat`` when it saturated in step 1 or in step 5.
``o_evt.rot_sat`` is the number of such rails in the word that is on the
outputs in that clock, plus one when a gain saturated in the clock before.
``o_evt.ref_miss`` is set with the output word it concerns. ``o_evt`` is 0 in
clocks without either.

Corner cases
------------

A word can hold the end of one block, a data symbol and the start of the next
unique word. The lines above still take at most two table entries per word. A
word never holds two block ends, because a block has at least 16 symbols. The
table holds 32 references and at most 20 are in use at once (one per 64 symbols
at the densest pilot spacing over 160 words, plus the pipeline). Tags are not
checked for consistency. A block that is cut short by a ``FLD_NONE`` gap and
later completed is not detected. Reset clears the word counter, so no word of
the delay line leaves after a reset until ``DELAY_WORDS`` new words have
arrived, and inputs are ignored while ``i_rst_n`` is low.

The derotator frequency tag is not used. Once the frequency-locked loop steers
the derotator, a step in the applied frequency bends the phase line between two
references. Removing it needs the frequency per symbol, which the unit cannot
form from a per-sample frequency without the samples per symbol.

Verification
------------

The unit testbench (``dv/unit/carrier``) runs both builds side by side on the
same tagged words. It builds frames from the frame format with a carrier phase
offset, a residual frequency offset and Gaussian noise, and feeds them with
random or no gaps between valid words. Two models written from this
specification check every output point: a bit-exact model of the arithmetic
above, which must match exactly, and a double-precision model of the same rules
without the fixed-point rounding, which must agree within 6 + 0.002 of the
magnitude in LSBs. The testbench also checks the output clock of every word
against ``t(n + DELAY_WORDS) + OUT_LAT``, the tags and beats, the ``ref_miss``
and saturation counts and the final status. It measures the phase error of the
data symbols of the last segment of chosen frames against the transmitted
symbols, with limits of four standard deviations of the segment mean predicted
from the noise, the shortest reference block and the segment length (doubled
for extrapolation).

.. list-table::
   :header-rows: 1

   * - run
     - case
   * - ``pilots``
     - unique word 32, N 700, P 128, amplitude normalization, 60% valid words
   * - ``dr12``
     - unique word 64, N 2,047, P 1,024, residual frequency 1.5e-4 of the
       symbol rate, a word every clock, last segments measured
   * - ``no_pilots``
     - unique word 32, N 1,500, no pilots, extrapolation from the unique words
   * - ``mixed``
     - back-to-back frames from two banks with P 64 and P 256, unique words
       16 and 48, a ``FLD_NONE`` gap that breaks the chain of references
   * - ``reset``
     - a reset in mid-traffic, then a word in the first clock after it
   * - ``saturate``
     - an amplitude target that saturates the output rails
   * - ``bypass``
     - ``ff_enable`` low
   * - ``acquire``
     - unique word 16, N 2,048, no pilots, 20 dB, static phase, three frames
       started at false peaks with ``FLD_DROP`` data and cut short by the next
       start, then accepted frames and one full-length header drop, all without
       ``FLD_NONE`` between them, the accepted frames measured
   * - ``acquire_pilots``
     - as ``acquire`` with P 256

Not covered by these runs: the gain clamp, a zero reference magnitude, a block
cut short by a gap, and word rates with long idle stretches beyond 50% valid
words.
