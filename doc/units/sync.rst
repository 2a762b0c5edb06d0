Frame synchronizer
==================

The frame synchronizer (``rdm_demap_sync``) finds the frames defined in the
frame format document in the word stream of ``rdm_compact``, follows them
with a flywheel and attaches a ``sym_tag_t`` to every symbol. The words
themselves pass through a fixed delay of 100 words, so the tags of a symbol
can depend on decisions that are made up to several hundred symbols after
the symbol was received.

Every decision is made on one of four views of the same word stream. Each
view is the input stream delayed by a fixed number of words.

.. list-table:: Views of the word stream
   :header-rows: 1

   * - View
     - Delay in words
     - Work done
   * - input
     - 0
     - differential search correlator
   * - check tap
     - 14
     - coherent unique-word check at the flywheel position
   * - header tap
     - 48
     - unique-word phase reference and header combining
   * - output
     - 100
     - tags and beats

All arithmetic on words advances only on ``i_valid``. The frequency
estimator, the Golay decoder and the length units are short clocked
pipelines that run once per frame. Their latency in clocks is never larger
than the same number of words, and the delays above are sized so that
every decision reaches the output before the symbols it labels.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_cfg``
     - in
     - ``search_thresh``, ``check_thresh`` (both unsigned 0.16), ``miss_limit``
   * - ``i_frame_cfg[1:0]``
     - in
     - committed frame configuration of both banks
   * - ``i_bank``
     - in
     - bank that a new frame takes
   * - ``i_dropout``
     - in
     - ``dropout_t`` from ``rdm_dropout``
   * - ``i_cut``
     - in
     - cut pulse from ``rdm_commit`` (commit of a decimation change)
   * - ``i_arm_hold``
     - in
     - from ``rdm_commit``, no frame is armed while it is high
   * - ``i_valid``, ``i_pts``, ``i_freq``, ``i_flush``
     - in
     - words from ``rdm_compact``, at most one per clock, with the derotator
       frequency applied to each word and the flush flag of each of the 8
       symbols
   * - ``i_step``
     - in
     - the timing loop's active half-symbol step (``ictl_cfg.step``)
   * - ``i_loud``
     - in
     - the input level is not steady, ``level_steady`` of ``rdm_top`` low
       (a gain loop loud or held by a fade, or the in-band level low)
   * - ``i_timing_lock``
     - in
     - the timing loop's lock (``o_stat.lock`` of ``rdm_ted``)
   * - ``o_valid``, ``o_pts``, ``o_freq``, ``o_step``, ``o_flush``
     - out
     - the input word 100 words earlier, with its flush flags
   * - ``o_tags``, ``o_beats``
     - out
     - tags of the 8 output symbols and the beat count of the word
   * - ``o_loss_mark``
     - out
     - with ``o_valid``, the output word is the first received after a loss
       of frame lock, or after a fall of ``i_timing_lock`` in frame lock
   * - ``o_cut_mark``
     - out
     - with ``o_loss_mark``, the loss came with a dropout
   * - ``o_loud_mark``
     - out
     - with ``o_valid``, ``i_loud`` was set when the output word was received
   * - ``o_lock_loss``
     - out
     - loss of frame lock for the units after the synchronizer:
       ``o_cut_mark`` after a dropout, otherwise with ``lock_loss``
   * - ``o_out_sym``
     - out
     - symbol number of the first output symbol without a flush flag, or of
       the next such symbol, registered with ``o_tags``
   * - ``o_next_valid``, ``o_next_sym``
     - out
     - the flywheel has a next start to arm, and its symbol number
   * - ``o_frame_len``
     - out
     - frame length in symbols of the last armed frame (14 bits)
   * - ``o_arm``, ``o_arm_sym``
     - out
     - a frame is armed in this clock, and its start (combinational)
   * - ``o_stat``, ``o_evt``
     - out
     - status and one-clock event pulses

Symbol positions and output timing
----------------------------------

A 16-bit position counter starts at 0 after reset and adds 8 on every input
word, so lane s of an input word has position pos + s (modulo 2^16). All
frame starts are kept as such positions. The counter wraps after 8,192
words, and every comparison of two positions is made on their 16-bit
difference.

A 32-bit symbol number starts at 0 after reset and adds, on every input word,
the number of its symbols whose ``i_flush`` bit is 0. Flush symbols have no
instant in ``rdm_ictl``, so symbol number s is the symbol of on-time instant
s, counted from 0 after reset, also after a dropout. The commit chapter gives
the strobe number of that instant. The commit sequencer sees every start as a symbol
number: ``o_next_sym`` and ``o_arm_sym`` extend a 16-bit position p to
sym + (p - pos), with the difference read as signed, where sym and pos are the
counters for the next input word. Predicted starts lie ahead of the input,
where no flush symbols are known, so the extension is exact.

The outputs are registered on the clock of an input word. When input word n
arrives, the output registers take word n - 100 with its tags and flush flags,
and ``o_valid`` is asserted in the following clock. ``o_out_sym`` of an output
word is the number of symbols without a flush flag in all earlier output words
since reset, and ``o_flush`` is 0 while ``o_valid`` is low. ``o_valid`` stays low for
the first 100 words after reset, while the delay line fills, and no frame is
searched for during that time. ``o_freq`` and ``o_step`` are ``i_freq`` and
``i_step`` of the same word.
``o_loud_mark`` is ``i_loud`` of the same word, carried on the line that
carries the loss marks (Dropout and cut). It is 0 while
``o_valid`` is low. The synchronizer does not act on it, and the carrier
recovery closes the frames of the marked words (carrier recovery chapter, Frames
received at a loud level).
The latency from ``i_valid`` of word n to ``o_valid`` of word n is therefore
100 words plus one clock, whatever the valid pattern. The output delay leaves
the header decision of every frame at least 4 words ahead of its first
header symbol at the output, even at one word per clock, so the header tags
below never wait.

The on-time point of lane s is ``i_pts[s * WORD_PTS / 8]`` in both builds.
Below, y denotes an on-time point as a complex number with 16-bit signed
rails. M(a, b) is the magnitude estimate max(\|a\|, \|b\|) + floor(min(\|a\|,
\|b\|) / 2), computed without loss of bits.

Search correlator
-----------------

For every symbol the differential product

   z_k = y_k * conj(y_(k-1))

is formed with full precision (33-bit rails), shifted right by 16 bits with
an arithmetic shift (floor) and saturated to 12-bit signed rails (-2,048 to
2,047). Saturations are not counted. The first product after reset uses an
undefined previous symbol, which is harmless because the search waits for
the delay line to fill.

For a candidate start n the correlation is

   C(n) = sum for k = 1 to L - 1 of a_k * r_k(z_(n+k))

where L is ``uw_len``, a_k = (1 - 2 uw[k]) (1 - 2 uw[k-1]), and r_k
multiplies by -j for odd k and by +j for even k. This is the conjugate of
the differential unique word d_k = s_k conj(s_(k-1)). The energy is

   E(n) = sum for k = 1 to L - 1 of M(z_(n+k))

C and E are exact 18-bit sums. Every term of C is one rail of z with its
sign changed or not. A negated term is formed as the one's complement of its
rail, which is one less, and the number of complemented terms is added once
in the second stage of the adder trees. The terms therefore keep 12 bits, and
the trees sum 8 terms to 15 bits, then 32 to 17 bits and all 64 to 18 bits
over their three stages. The peak metric is P(n) = M(C(n)) (18 bits),
and the candidate passes when

   P(n)[17:2] * 2^16 >= search_thresh * E(n)[17:2]

with an unsigned 16 x 16 product and E(n)[17:2] is not zero. A noiseless
unique word gives P = E, so ``search_thresh`` is the fraction of the ideal
peak (0x8000 is one half). The second condition keeps a silent input (a fade
with valid still high) from passing every candidate.

Random data also passes now and then, and a false peak holds the acquire
state until its header fails, about 700 symbols later. The reset value of
``search_thresh``, 0xCC00, keeps false peaks on QPSK data at Es/N0 1 dB to at
most one in 500 searched words for every unique-word length from 16 to 64.
The measured rates are given under the testbench below. The cost is
detection at low Es/N0. At 6 dB a unique word passes with a probability of
about 0.76 for 16 symbols and 0.82 for 64 symbols, against 0.92 and 0.99 at
0xC000 (estimated from the distribution of P/E, not measured), so a search
at 6 dB usually takes the first or second frame.

A search hit is not taken while ``i_dropout.active`` is high, while any of
the last 24 input words held a symbol with its ``i_flush`` bit set (a window
that holds flush symbols and a few real ones could pass on those alone), or,
for 512 symbols after a cut, when the candidate start lies before the cut.

The correlator is a pipeline that advances on input words. The candidates
n of input word X (n = 8X to 8X + 7, words counted from 0 after reset) are
summed from the products of words X to X + 8, whatever ``uw_len``. The taps
take the unique word and length of bank ``i_bank`` in the clock of word
X + 11, the threshold is read in the clock of word X + 16, and the pass
flags are registered in the clock of word X + 17. In the search state, the
candidate with the largest P among those that pass starts a frame, with the
lowest lane winning a tie. This choice is registered in the clock of the
next input word, m = X + 18, and the frame is decided in the clock after m.
The state must be search in the clock of m and in the clock after it, and
``i_cut`` and ``i_dropout.active`` must be low in the clock of m. The flush
rule above covers input words m - 24 to m - 1, and the fill rule blocks
m = 0 to 99. The cut block ends in the first clock, valid or not, in which
the position of the input word less the cut position is above 512 as a
signed 16-bit number. C(n) of the chosen candidate is kept for the frequency
estimate.

Frequency estimate
------------------

Frequencies are 16-bit two's complement numbers in turns per symbol (2^16
is one turn), and all arithmetic on them is modulo 2^16. Every word carries
on ``i_freq`` the derotator frequency F_n that was applied to it (signed,
2^-32 cycle per sample). With h the top 18 bits of ``i_step`` (samples per
half-symbol in 2.16 format), the applied frequency of word n per
half-symbol is formed as in the carrier recovery,

   f_n = (F_hi * h + ((F_lo * h) >> 16)) mod 2^32

with F_hi bits 31 to 16 of F_n read as signed and F_lo bits 15 to 0. The
applied frequency per symbol is v_n = f_n[30:15], in turns per symbol like
w. When ``i_step`` is 0, every v_n is 0.

The frequencies that the synchronizer keeps are the residual frequency of a
word plus its v_n, so they do not change when the frequency-locked loop
steers the derotator. Word n of a frame with frequency w is rotated by the
residual w_n = w - v_n. The synchronizer keeps one estimate w_hat, which is 0
after reset. A frame found by the search takes a + v as its coarse frequency,
where a is the angle of C at its start and v is v_(m-1) for the word m in
whose clock the search registered the pick. w_hat takes the same value at the
end of the 8th clock after the decision (the CORDIC). A prediction armed
before then is armed with the previous w_hat, and the check engine replaces
it with the new value in that clock (see below). A frame placed
by the flywheel takes w_hat, as it is at the end of the clock in which the
frame is decided, as its coarse frequency, so an estimate that w_hat takes
in that clock is used. The header engine then refines the estimate of a found
frame from its own unique word, and that of every frame whose header decodes
from its unique word and header together (see below).

Angles are taken by a pipelined CORDIC in vectoring mode. It first folds
the vector into the right half plane. When the real part is negative, both
rails are negated and the angle starts at 0x8000, otherwise it starts at 0. The rails are then held in 21 bits, and 14
iterations i = 0 to 13 follow. When y >= 0, x += y >>> i, y -= x >>> i (with
the old x) and the angle increases by A_i, otherwise x -= y >>> i,
y += x >>> i and the angle decreases by A_i. The angle table A_i is 8192,
4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, and the
angle wraps modulo 2^16. The lag-1 angle of C alone is too noisy to carry
the phase across the header (its standard deviation, estimated from the
per-symbol phase noise, is about 0.007 turn per symbol at 15 dB with a
16-symbol unique word), which is why every frame refines it.

Frequency removal and known symbols
-----------------------------------

The check tap and the header tap contain the same coherent engine. It holds
up to two pending frames and one active frame. A frame is loaded with its
start S, its frequency w, its unique word and L, and becomes active in the
first word for which S - pos, as a signed 16-bit number, is at most 16, where
pos is the position of lane 0 of the word at the tap. S is taken before a
slip of the same clock moves it, and the frame is moved by that slip as it
becomes active. It stays active
until its window of offset +1 has ended. Reset leaves the engine without an
active frame, and an engine without one forms no window, reports no check
result and slices no header, so neither reset nor the wrap of the position
counter can start a window.

The check engine is emptied by a stop of the flywheel. In the clock of the
stop it drops its pending frames, ends its active frame without a result and
discards every result still in its pipeline, and no frame becomes active in
that clock. A frame of the old chain therefore never delays the first arm of
the next chain, and every result that the engine reports belongs to the
oldest frame armed since the last stop.

The first predictions after a search are armed before the estimate of the
found frame is ready. In the clock in which w_hat takes that estimate, every
pending frame of the check engine, a frame loaded in that clock and the
frequency w of the phase below take the estimate, from the next word on. The
window of offset -1 of the first prediction reaches the engine no earlier
than that next word, even for a frame of the minimum length at one word per
clock, so the whole window is rotated by the new estimate.

The engine keeps a 16-bit phase F, which is 0 after reset and advances by
8w_n on every word n, where w_n = w - v_n with v_n the applied frequency of
the word and w the frequency of the last frame that became active (of the
pending frame in the word where it becomes active, and 0 before the first
frame after reset). The first 14 words at the check tap and the first 48
words at the header tap after reset are taken with v_n = 0, because the
taps hold no word of their own yet. Lane s of word n uses
phi = F + s * w_n. The rotation is taken from a table T(i) = round(16384 * cos(2 pi i / 256)),
i = 0 to 64. With a = phi[15:8], q = a[7:6] and i = a[5:0], the cosine and
sine are (T(i), T(64-i)) for q = 0, (-T(64-i), T(i)) for q = 1,
(-T(i), -T(64-i)) for q = 2 and (T(64-i), -T(i)) for q = 3. The rotated
symbol is

   y'_re = sat((y_re * c + y_im * s) >>> 14)
   y'_im = sat((y_im * c - y_re * s) >>> 14)

where sat limits to -32,767 to 32,767.

For each offset e in (-1, 0, +1) and each symbol with frame index
kk = position - (S + e) in 0 to L - 1, the term is

   t = (1 - 2 uw[kk]) * (-j)^(kk mod 2) * y'

These terms are summed into C_e (22-bit exact sums), and E = sum of M(y')
over the window of offset 0. The engine reports, after the window of offset
+1 has ended, the magnitude G_e = M(C_e) (22 bits) and

   pass_e = G_e[21:6] * 2^16 >= check_thresh * E[21:6]

and E[21:6] is not zero, as in the search, so that a silent window (a fade
with valid still high) never passes.

Because the common factor exp(j pi / 4) of the pi/2-BPSK symbols is not
removed, a noiseless unique word gives C_0 = abs(C_0) exp(j (theta - pi/4)).
Only magnitudes and the projection below use C_0, so the factor cancels.

Flywheel and unique-word check
------------------------------

While ``i_arm_hold`` is high no frame is armed. The commit sequencer holds
the chain this way at the target of a commit until the new bank is in place.

Once a frame has started, the flywheel predicts the next start as the
start plus the frame length L + 96 + N + 32 * floor((N - 1) / P), with the
pilot term only when ``pilot_en`` is set. The frame length and the beat
count are computed without a divider, by a 7-step restoring division of
floor((N - 1) / 32) by ``pilot_code`` + 1. The division is made for both banks
and the frame's bank selects the quotient, because the bank of a decision is
known only late in its clock. The length unit has a latency of 2 clocks.

The check engine at the check tap is armed with each predicted start p as
soon as p is known and the engine holds no pending frame. It is armed with
the current w_hat and with the unique word and length of bank ``i_bank``,
and ``i_bank`` at that moment is the bank of the predicted frame. The next
prediction is made from that bank's frame length. Up to four predicted
frames can be waiting for their check.

Each predicted frame also keeps its target start, which is p corrected by
every slip decided after it was armed. A slip also moves, by the same
symbol, the start of every frame that waits in the check engine and has not
yet become active there, including a frame loaded in the clock of the slip.
The check of a frame therefore covers its target and the symbols on either
side unless a slip was decided after the frame became active. When its check
result arrives, only the offsets e with s + e within one symbol of the
target are candidates, where s is the start that the check engine used. The
candidate with the largest G_e is chosen. The candidate at the target wins a
tie, and of two others the one with the lower e wins. Then:

.. list-table:: Check outcome
   :header-rows: 1

   * - Case
     - Frame
     - Counters and events
   * - chosen candidate passes, at the target
     - starts at the target, decided by its header
     - miss count cleared
   * - chosen candidate passes one symbol off the target, and the miss
       count plus one is below the limit
     - timing slip: starts at p + e and is dropped, and the previous frame
       is closed with ``aborted`` if it was accepted
     - ``slip`` and ``slip_drop``, miss count incremented, all later
       predictions move by the same symbol
   * - chosen candidate passes one symbol off the target, and the miss
       count plus one reaches the limit
     - not placed
     - ``slip``, ``lock_loss`` when in lock, state goes to search
   * - no pass, and the miss count plus one is below the limit
     - starts at the target, decided by its header
     - ``uw_miss``, miss count incremented
   * - no pass, and the miss count plus one reaches the limit
     - not placed
     - ``uw_miss``, ``lock_loss`` when in lock, state goes to search

The limit is ``miss_limit``, and a value of 0 acts as 1. When the state
returns to search (a stop), the armed frames are forgotten and the check
engine is emptied as described above, so no result of a check that was
outstanding at the stop is reported.

In lock the headers keep a second count against the same limit. The header
of every frame placed by the flywheel (at its target after a pass or a miss)
that is not dropped by a slip, a failed acquisition or a cut adds one when
it fails or mismatches, and ``frame_ok`` clears the count. When the count
plus one reaches the limit, the state goes to search with ``lock_loss``, the
flywheel stops as on a check at the limit, and a check result of the same
clock is discarded. The count is cleared whenever the state is not lock. A
header result is decided before a check result of the same clock.

The second count is needed because a window without a unique word can pass
the check. At the reset ``check_thresh`` of one eighth, a window of noise, of
data or of frames of another length passes at one of its three offsets most
of the time, and a window inside a header, whose code bits repeat over four
symbols, can pass at the target. A chain that slips on every frame reaches
the limit through the miss count, and a chain that passes at its target
reaches it through its failed headers. Without an accepted header, one of
the two counts reaches a limit n by the n^2-th frame after the frames have
gone or moved, whatever ``check_thresh`` is, plus the latency of the last
header result. The longest sequence below both limits is n runs of n - 1
slips separated by n - 1 passes at the target. A header at 1 dB fails far
too rarely to reach the limit (the ``dr9`` runs require no header failure at
all), so the frames in lock are still decided by their headers alone.

A miss at low Es/N0 is normal operation and costs no data, because the frame
is still placed and its header decides it. With ``check_thresh`` 0x8000 a
16-symbol unique word at 1 dB misses about 4e-4 of its checks, and 32 or more
symbols about 3e-6 or fewer (estimated from the distribution of G/E at the
target offset, not measured). Verification must therefore accept such misses
below the miss limit, while every frame must still be placed.

Decision timing
---------------

The word pipelines advance on ``i_valid``, so their latencies are counted in
input words, and the short per-frame units after them in clocks. Input word
T + D is the word that brings word T to a tap of delay D (14 for the check
tap, 48 for the header tap).

.. list-table:: Latencies
   :header-rows: 1

   * - Result
     - When
   * - check result of a frame
     - T is the check-tap word holding S + L, the end of the offset +1 window.
       The result is registered in the clock of input word T + 25, and the
       outcome, the decision and the state change are made in the clock
       after it.
   * - header result
     - T is the header-tap word holding header symbol 95. The codeword is
       registered in the clock of input word T + 75, and the decoder result
       is decided 5 clocks after that clock, with ``frame_ok``, ``hdr_fail``,
       ``hdr_mismatch`` and the state change.
   * - w_hat of a found frame from its unique word
     - T is the header-tap word holding S + L - 1. The halves are taken in
       the clock of input word T + 54, and w_hat takes the refined value at
       the end of the 14th clock after that clock.
   * - w_hat refined over unique word and header
     - at the end of the 15th clock after the clock in which the header
       result is decided
   * - frame record at the tag queue
     - 2 clocks after the decision
   * - chain start of a found frame
     - 2 clocks after its decision, so ``o_next_valid`` can rise 3 clocks
       after the decision
   * - flywheel outputs after an arm in clock A
     - ``o_next_valid`` is low from A + 1. ``o_next_sym`` and ``o_frame_len``
       take the next start and the new length, and ``o_next_valid`` rises
       again, from A + 3
   * - arming of a predicted start
     - the first clock in which the chain has a start, the length of the
       previous arm has returned (2 clocks), the check engine holds no
       pending frame, ``i_arm_hold`` is low, the state is not search, no
       stop is decided and fewer than 4 frames are armed
   * - events on ``o_evt``
     - one clock after their decision

States
------

.. list-table:: State transitions
   :header-rows: 1

   * - State
     - Event
     - Next state
   * - ``SYNC_SEARCH``
     - a search peak passes (after the delay line has filled)
     - ``SYNC_ACQUIRE``
   * - ``SYNC_ACQUIRE``
     - header of the found frame decodes and matches
     - ``SYNC_LOCK`` (``lock_gain``)
   * - ``SYNC_ACQUIRE``
     - header of the found frame fails or mismatches
     - ``SYNC_SEARCH``
   * - ``SYNC_ACQUIRE`` or ``SYNC_LOCK``
     - miss limit reached by a check
     - ``SYNC_SEARCH`` (``lock_loss`` only from lock)
   * - ``SYNC_LOCK``
     - miss limit reached by a header
     - ``SYNC_SEARCH`` (``lock_loss``)

Predicted frames are checked in the acquire state with the same rules as in
lock. The header result of any frame found by the search decides the acquire
state, also when that frame was found before the last return to search and
its header was still outstanding. Such a late result then decides the
acquisition of the frame found after it, and a failure drops that frame with
the others placed after the failed one. When the acquisition fails, every frame placed after the found frame
is dropped and the flywheel stops. Reset enters ``SYNC_SEARCH`` with the
miss count and the frame id at 0. The state register changes one clock
after its cause, in the same clock as the events of that cause, so
``lock_loss`` is always seen at the port with the state search.

Header
------

The header engine at the header tap is loaded with every decided frame,
its start S and its coarse frequency w. When the unique word ends it takes
the phase reference r = (C_0,re[21:6], C_0,im[21:6]), and at full precision
(22-bit rails) the sum A of the offset-0 terms with kk < floor(L/2), the
whole sum C_0 and the second half B = C_0 - A.

The residual frequency follows from the phase step between the halves,
which are about L/2 symbols apart. A and B are first brought to 16-bit rails
by a common shift (normalization). With t the position of the highest bit
that differs from the sign bit in any of the four rails (t = 0 when all are 0
or -1), every rail v becomes v >>> (t - 14) when t > 14 and v << (14 - t)
otherwise, kept to 16 bits, so the largest rail has its top magnitude bit at
bit 14. The estimate therefore does not depend on the amplitude of the
symbols. The cross product X = B * conj(A) of the normalized halves is formed
exactly (33-bit rails), rounded to 18-bit rails as (X + 2^14) >>> 15, and its
angle a is taken by the CORDIC above. With R(L) = floor((2^17 + floor(L/2)) /
L), the residual in 2^-24 turn per symbol is

   u = (a * R(L)) >>> 8         for a frame found by the search
   u = (a * R(L)) >>> (8 + g)   for a flywheel frame whose check passed at the target
   u = 0                        for a frame that missed its check or slipped

The gain index g is 1 for the first confirmed flywheel frame after a frame
found by the search, and grows by one with each further confirmed flywheel
frame up to 5. Frames with u forced to 0 leave it unchanged, and reset sets
it to 5. The header of the frame is rotated by u (below). For a frame found
by the search, w_hat also takes

   w_hat = w + ((u >>> 8) + u[7])

which rounds half up, so the frames placed before its header has decoded
start from the unique-word estimate. The estimate of every other frame comes
from its decoded header (see the refinement below).

The unique-word measurement alone is noisy at low Es/N0 (its standard
deviation is about 0.04 rad per symbol with a 16-symbol unique word at 1 dB,
estimated from the phase noise of the two halves), which is about 4 rad at
the end of the header. The weight 2^-g keeps its share of the header
rotation small in lock, where w_hat carries the frequency.

Header symbol m (m = 0 to 95, frame index k = L + m) gives the term
h = (-j)^(k mod 2) * y'. The 4 terms of code bit j are summed exactly into
18-bit rails, and g = (g_re[17:2], g_im[17:2]). The code bit is rotated by
the residual phase between the unique-word centre and its own centre,
which are d_j = floor(L/2) + 4j + 2 symbols apart. The phase
psi = ((u * d_j) >>> 8) modulo 2^16 selects a cosine and sine from the table
above, and

   g'_re = sat((g_re * c + g_im * s) >>> 14)
   g'_im = sat((g_im * c - g_re * s) >>> 14)

with sat as above. The code bit is

   c[j] = 1 when g'_re * r_re + g'_im * r_im < 0, else 0

Code bits wait 14 words before this rotation so that u is known. Each code
bit carries a tag that counts the ends of unique words modulo 3, and r and u
are kept for three tags. With a frame of the minimum length (16-symbol unique
word and one data symbol) the last code bits of a frame are still in the hold
when the unique word of the next frame but one has ended, so two sets would
let that frame overwrite the reference. The header of a frame is sliced once,
and nothing leaves this hold in the first 14 words after reset.

The 24 code bits are decoded algebraically with the matrix B of the frame
format. With the received bits split into c_lo = c[11:0] and
c_hi = c[23:12], the syndrome is s = c_hi XOR c_lo B and s2 = sB. The first
rule that applies gives the error pattern (e_lo, e_hi), which is added to
the received bits, with e_i the unit vector i and b_i row i of B:

#. weight(s) <= 3 gives (0, s)
#. weight(s XOR b_i) <= 2 for some i gives (e_i, s XOR b_i), lowest i
#. weight(s2) <= 3 gives (s2, 0)
#. weight(s2 XOR b_i) <= 2 for some i gives (s2 XOR b_i, e_i), lowest i

Otherwise the header is not decodable. Every pattern of up to 3 errors is
corrected, and every pattern of 4 errors is reported as not decodable. The
decoder has a fixed latency of 4 clocks and accepts one codeword per clock.

The decoded h = c_lo is compared with the configuration of the frame's bank
(modulation with h[1:0], pilot_en with h[2], pilot_code with h[7:3]), and
its spare bits h[11:8] must be zero. A header with a spare bit set comes
from a format that this release does not know, so it does not match. A
header whose 96 symbols are all zero does not match either, because it
slices to the all-zero codeword, which decodes. A decodable header that
matches accepts the frame and pulses ``frame_ok``. A header that is not
decodable pulses ``hdr_fail``, and a decodable one that does not match
pulses ``hdr_mismatch``. Either drops the frame. Headers of frames dropped
by a slip or by a failed acquisition make no event. ``last_header`` takes
every decodable h.

The slicer serves one header at a time. A frame takes it over in the word at
the header tap that holds its symbol 8, and a header that is still open in
that word (its last symbol lies in a later word) is given up. Frames of one
chain are at least a frame length apart, so this happens only when the
search finds a frame while a frame of the stopped chain is still in its
header at the header tap, for example 119 symbols after a frame placed by a
failed acquisition with a 44-symbol unique word. A given-up header is
reported in order with the other header results, at the time its result
would have come had its last symbol been in the word in which it was given
up. It drops its frame and leaves ``hdr_known``, ``last_header`` and w_hat
alone, and it makes no event, decides no acquisition and does not count in
lock. Every frame loaded into the header engine therefore has exactly one
result, and that result comes before the first header symbol of the frame
reaches the output.

Refinement over unique word and header
--------------------------------------

Every frame whose header decodes, and whose u was not forced to 0, refines
w_hat over its unique word and header together. The decoder returns the
codeword c of the decoded h, which re-modulates the rotated code bits g'_j
that the slicer used (they are kept for the last two headers). The block
of L + 96 symbols is split into two halves near its middle at code bit
J = floor((100 - L) / 8), and

   P_1 = C_0 + 4 * sum over j < J of (1 - 2 c[j]) g'_j
   P_2 =       4 * sum over j >= J of (1 - 2 c[j]) g'_j

with exact sums (25-bit rails), where the factor 4 gives every header symbol
the weight of a unique-word symbol. The halves are contiguous, so their
centres are (L + 96) / 2 symbols apart whatever J is. P_1 and P_2 are
normalized by a common shift as above, and the angle e of P_2 * conj(P_1) is
taken in the same way as a. The code bits were rotated by u, so e measures
the frequency left after w + u, and with Q(L) = floor((2^17 + floor((L +
96) / 2)) / (L + 96)) the frame frequency less w is, in 2^-24 turn per symbol,

   f = u + ((e * Q(L)) >>> 8)

The update takes the weight of the frame's own unique-word step,

   d = (f >>> (g + 7)) modulo 2^17
   w_hat = w + (d >>> 1) + d[0]

with g = 0 for a frame found by the search and the g used for u otherwise.
A found frame therefore takes the measurement whole, and the weights in lock
are 1/2, 1/4, 1/8, 1/16 and then 1/32 as for u. When a found frame's
unique-word value reaches w_hat in the same clock, the found frame's value
is taken. A header that is not decodable leaves w_hat alone. Headers arrive at least
14 words apart, because a frame holds at least 113 symbols, and the
refinement takes 13 clocks, so it holds the values of one frame at a time.

The standard deviation of a two-half measurement over n symbols is about
sqrt(8 / (n^3 Es/N0)) rad per symbol, so the block is (1 + 96 / L)^1.5 times
more accurate than the unique-word halves, 18 times at L = 16 and 4 times at
L = 64. At 1 dB with L = 16 this is about 2e-3 rad per symbol (estimated, not
measured), and with the weight 1/32 the noise of w_hat moves the phase at the
end of a header by about 0.03 rad.

Tags and beats
--------------

A frame is placed at its start S with its frame id and its bank. The id counts
the frames decided before it, modulo 16, so the first frame after reset has
id 0. Symbols are tagged by their frame index
q = position - S as described in the frame format. The frame ends at the
earlier of S plus its length and the next frame's start, and its last
symbol carries ``eof``. In the normal case this is the last data symbol. A
frame found by the search can start in the unique word or header of a frame
of the stopped chain, which then ends with ``eof`` on that field.
When the next frame starts one symbol early, the frame loses its last
symbol. A pilot block that does not end before the last symbol of its frame,
which a slip or a cut can leave, is not part of the frame. Its symbols are
``FLD_NONE``, and the data symbol before the block is the frame's last symbol
and carries ``eof``. An unfinished block therefore never reaches the carrier
recovery as a reference block, and none of its symbols is counted as data, so
the frame carries no more data symbols than its layout has before its end.
When the next frame starts one symbol late, the symbol between the two frames
is ``FLD_NONE``.

Data symbols of an accepted frame are ``FLD_DATA``, and those of a dropped
frame are ``FLD_DROP``, including the ``eof`` symbol. ``aborted`` is set on
the ``eof`` symbol when the frame was accepted and the next frame was
placed by a slip. The output stage then also pulses ``slip_drop`` for the
aborted frame. A frame that ends in or just before the padding of a dropout
flush also carries ``aborted`` (Dropout and cut). The beat count of the frame's bank configuration, computed
for the lane of its first data symbol, is given on the word of the first
data symbol when the frame is accepted. A frame shortened by a slip keeps
the beat count of its full length.

``FLD_NONE`` symbols carry frame id 0 and bank 0.

Header symbols of a frame whose header decoded and matched the committed
configuration carry ``hdr_known`` = 1 and ``hdr_bit`` = c[m / 4], the bit of the
re-encoded codeword c = (h B, h) of the decoded information bits h, for
header symbol m. Every other symbol, and the header symbols of a frame whose
header did not decode, did not match or was cut, carries 0 in both fields. A
miscorrected codeword that still matches is the residual risk, and the
carrier's estimator then takes wrong known symbols for one frame. The decoder
delivers the codeword with the information bits, and the synchronizer keeps
one codeword per frame id.

Dropout and cut
---------------

``i_dropout.start`` or ``i_cut`` in a clock in which the position counter
holds pos makes the cut position C = pos + 8, which is the end of the first
word received in or after that clock (the compactor's partial word after a
dropout). In the same clock the state returns to search, ``lock_loss`` pulses
if the state was lock, the flywheel stops and outstanding checks are
discarded, as on a loss of lock. A check, search or lock event decided in the
same clock is dropped.

Every loss of frame lock (``lock_loss``, from a check, the header count or a
cut) and every fall of ``i_timing_lock`` in a clock whose state is lock marks
the first word received after that clock. Losses owed to the same word make
one mark. The mark travels through a line beside the output delay and sets
``o_loss_mark`` with that word on the outputs, and ``o_cut_mark`` as well when
the loss came with ``i_dropout.start``. The frames received whole before the
loss are still in the output delay, so the units after the synchronizer see
the loss only after their last word. ``o_lock_loss`` is high with
``o_cut_mark`` after a dropout and with ``lock_loss`` otherwise, because the
carrier loop takes every other loss at once.

Every frame placed before the cut is handled against C:

- a frame that ends at or before C is passed on unchanged,
- a frame that starts before C and ends after it ends at C - 1, and that
  symbol carries ``eof`` and ``aborted`` whatever its field. When C - 1 lies in
  a pilot block, the rule of the previous section applies: the symbols of that
  block before C are ``FLD_NONE``, and the data symbol before the block carries
  ``eof`` and ``aborted``,
- a frame that starts at or after C is removed.

Padding symbols of the compactor's partial word lie before C, so they carry
the tags of the frame that the cut trims, and the last of them carries its
``eof`` and ``aborted``. Every flush symbol at or after C is ``FLD_NONE``.

A frame whose header ends after C is dropped, with no header event and no
``hdr_known``. A frame that was not yet decided at the cut (its unique-word
check had not returned) is never placed, so its symbols stay ``FLD_NONE``.
Frames that were decided before the cut but reach the record queue after it
are handled the same way. The words keep moving, so the decided frames
received whole before the cut leave the synchronizer whole, pushed out by the
flush words. A search after the cut starts no frame before C.

Every frame that a cut drops counts once in ``cut``. These are the decided
frames that start before C and end after it (trimmed), the armed frames that
start before C and whose check had not returned (never placed, also when they
end at or before C, which frames shorter than the check latency can), and the
predicted start of the chain when it lies before C and is not yet armed. A
decided frame that ends at or before C, and a frame that starts at or after C,
is not counted. Since every frame is longer than a word, a cut normally counts
one frame, and more with frames of a few hundred symbols or less. The count of an
undecided frame is taken in the clock of the cut, that of a decided frame in
the clock in which its record is trimmed (the clock of the cut, or the clock in
which a record decided before the cut reaches the record queue). Counts wait in
a register and leave as one-clock ``cut`` pulses, one per clock. The count of
undecided frames leaves from the clock after the cut. The count of a trimmed
record is first registered in the tag unit, so it leaves from the second clock
after it is taken.

A frame that ends at or before C can still end in the padding. The symbols
that are in flight between the input and the compactor at a dropout are lost,
so the first flush word holds fewer real symbols than the flywheel expects, or
none, and the flywheel's end of the last frame before the gap can lie on
padding. In the gateway build the equalizer also filters every symbol with the
points of the 4 symbols after it (``CENTRE_TAP`` later T/2 points, equalizer
chapter), so a frame that ends fewer than 4 symbols before the first padding
symbol has its last symbols filtered with padding points. Both are closed as
aborted at the output. An ``eof`` symbol carries ``aborted`` when it, or one of
the R symbols after it, has its flush flag set, with R = 4 in the gateway build
and R = 0 in the telemetry build, which has no equalizer. The frame keeps its
length and beat count, and it is not counted in ``cut`` or ``slip_drop``. The
symbol made of a pending on-time point has a zero mid-symbol point and is the
last real symbol before the padding, so the rule covers the symbols that the
equalizer filters with that point as well. The flags of the word after the
output word come from a second delay line, two words shorter than the output
delay, whose output is registered on every input word.

Status and events
-----------------

.. list-table:: ``sync_stat_t``
   :header-rows: 1

   * - Field
     - Meaning
     - Reset
   * - ``state``
     - search, acquire or lock
     - search
   * - ``lock``
     - state is lock
     - 0
   * - ``last_header``
     - last decodable header
     - 0
   * - ``frame_id``
     - id of the last decided frame
     - 0

Events are registered one-clock pulses. ``frame_ok``, ``hdr_fail`` and
``hdr_mismatch`` come one clock after the decoder output. ``uw_miss``,
``slip``, ``slip_drop``, ``lock_loss`` and ``lock_gain`` come one clock after
the decision. A second ``slip_drop`` in the same clock is delayed by one
clock. ``cut`` follows the rule of the previous section.

Implementation
--------------

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``rdm_demap_sync``
     - position and symbol counters, delay taps, the sub-units and their wiring
   * - ``rdm_demap_sync_ctrl``
     - state machine, header results, decisions and the per-frame results
   * - ``rdm_demap_sync_freq``
     - applied frequency per symbol and its alignment with the on-time points
   * - ``rdm_demap_sync_issue``
     - last decision, frequency estimate w_hat and the header issue queue
   * - ``rdm_demap_sync_search``
     - registered search peak of a word, flush hold and cut block
   * - ``rdm_demap_sync_fly``
     - flywheel chain, armed checks and the check outcome
   * - ``rdm_demap_sync_out``
     - output delay line, flush flags of the next word, output registers,
       output symbol number and events
   * - ``rdm_demap_sync_corr``
     - differential products and the 8-offset search correlator
   * - ``rdm_demap_sync_coh``
     - frequency removal and the coherent sums at three offsets
   * - ``rdm_demap_sync_hdr``
     - residual frequency, header combining and slicing
   * - ``rdm_demap_sync_refine``
     - rotated code bits of the last two headers and the refinement over
       unique word and decoded header
   * - ``rdm_demap_sync_atan``
     - 14-iteration CORDIC, two iterations per stage
   * - ``rdm_demap_golay``
     - algebraic Golay decoder, 4 stages, and the re-encoded codeword
   * - ``rdm_demap_sync_len``
     - frame length, pilot period and beat count (restoring division)
   * - ``rdm_demap_sync_tag``
     - frame queue and per-symbol tags at the output
   * - ``rdm_demap_sync_delay``
     - word delay line in a one-port RAM
   * - ``rdm_demap_sync_pkg``
     - rotation table, reciprocal table, Golay parity rows and shared types

Each delay line stores two words per row of a one-port RAM behind
``rdm_ram_1p``. The row of a pair is written on the second word of the pair
and read on the first word of a pair, two words before it is needed, so
the single port is never asked for two accesses in one word. The read data
is taken in the clock after the read. The check tap line is two words
shorter than the check delay, because the applied frequency takes two words
to form and the on-time points wait for it in registers.

.. list-table:: Delay-line RAMs (gateway build)
   :header-rows: 1

   * - Line
     - Rows x bits
   * - check tap, on-time points and applied frequency
     - 8 x 544
   * - header tap, on-time points and applied frequency
     - 32 x 544
   * - output, all points, frequency and flush flags
     - 64 x 1,104 (64 x 592 in the telemetry build)
   * - flush flags of lanes 0 to 3 of the next output word (gateway build only)
     - 64 x 8
   * - code-bit hold in the header engine
     - 16 x 190

Limitations
-----------

The rule for frames that end in or near the padding sees only flush flags. A
cut through ``i_cut`` comes without padding, so a frame that ends fewer than 4
symbols before its C is passed on whole, although the equalizer filters its
last symbols with the points of the symbols after C. This case is not run.

A frame whose header is given up is dropped even when it is a true frame.
Frames placed by a failed acquisition are dropped anyway, but after a loss of
lock by headers the frames placed before the loss are decided by their own
headers unless the search finds a frame in one of them. This case is not run.

The check of a predicted frame uses the estimate w_hat held when it is
armed, which is the estimate of a frame one or more frames earlier. Only the
predictions armed before the estimate of a found frame is ready take that
estimate later.

With a 16-symbol unique word the refinement of a found frame still leaves
an error of about 0.008 rad per symbol at 15 dB (estimated, not measured),
so the far end of the header can be 1 rad off and the header of a found
frame can fail. Longer unique words, and the smoothed estimate in lock,
make this rare.

The applied frequency is taken per word, while the derotator can change it
at any sample. A step inside a word is therefore applied from the first
word that carries it, which leaves a phase error of at most 8 times the
step for the rest of the frame. In lock the estimate follows a step of the
channel's own frequency with a time constant of about 32 frames, and the
headers in between are rotated by the wrong frequency. A search after a
loss of lock starts the weights again at the full measurement.

Below the reset value false peaks grow fast for short unique words. At
``search_thresh`` 0x9000 the ``false_peaks`` runs measure a false peak in 13%
of the searched words with 16 symbols and in 1.8% with 24 symbols, so a
search at 1 dB spends most of its time in the acquire state of false frames.
Noiseless 8PSK data with a unique word of 17 symbols behaves the same at
0x9000. The search then took a false peak within a few hundred symbols each
time it resumed, and only 2 frames of 4 were found within 27,000 clocks
(``telemetry/ctrl_stall_worst_8psk`` before its run was given the reset value).

The header of a frame is rotated by its own unique-word step u and by w_hat,
which comes from the headers of earlier frames. A frame found by the search
has no earlier header, so its header rests on the unique word alone (see
above), and only frames in lock gain from the refinement over the header.
A header that is not decodable leaves w_hat where it was, so a long fade in
lock is followed by the estimate of the last decoded header.

A search window that holds only a few differential products, because the
input was exactly zero before them (a fade with valid still high that ends
while the search runs), passes the search whatever those products are, since
one product alone gives P = E. The false frame is dropped by its header, and
the frames that arrive before that are lost. Noise on the input during the
fade avoids it (reasoned, not run), and the ``fade`` run ends its fade before
the search resumes.

Two slips decided for the same prediction are not followed, because only
offsets within one symbol of the target are candidates. Two slips in the
same direction on consecutive frames are followed only when the first is
decided before the second frame becomes active in the check engine, 16
symbols or less before its start. With a data field of a few symbols this
is not the case, and the second frame is then counted as a miss and placed
at its target.

Testbench
---------

``dv/unit/sync`` runs a gateway and a telemetry instance on the same words
and checks every tag, including ``hdr_known`` and ``hdr_bit``, against a
frame-level model. The runs ``dropout_uw``, ``dropout_hdr``, ``dropout_data``
and ``dropout_pilot`` cut frame 5 of 12 in its unique word, header, third
pilot block (12 symbols in, after 256 data symbols) and second pilot block,
feed 120 zero words, and then the rest of the stream.
Each checks the tags up to the cut, that every word of the flush carries
``FLD_NONE``, that the frame at the cut is either removed (cut before its
decision, the first two runs) or trimmed with ``eof`` and ``aborted`` on its
last symbol (the last two runs, required, with the unfinished pilot block of
each left out of the frame), one ``lock_loss``, no header
failure or unique-word miss, and that the synchronizer relocks by search.
``cut_data`` does the same through ``i_cut`` without flush words.
``dropout_partial`` repeats the cut of ``dropout_data`` with three real
symbols at the low end of the first flush word, as a flushed partial word
carries them, and counts them in the expected symbol numbers, flush flags
and predicted starts. ``cut_uw`` cuts the stream through ``i_cut`` four
symbols after the unique word of frame 5, while the correlator still holds
that unique word, and checks the tags and cut events as the other cut runs do.
``cut_pilot_end`` cuts through ``i_cut`` with C at the end of the third pilot
block of a frame, so that the block ends at the frame's last symbol and is left
out, and ``cut_pilot_after`` one word later, so that the block is kept and the
frame ends in its data. Every cut run also checks that the trimmed frame
carries exactly the data symbols of its layout before its ``eof``.
``dropout_short`` cuts frame 10 of a stream of 114-symbol frames (16-symbol
unique word, 2 data symbols). Any frame that starts less than 300 symbols
before the cut may still wait for its check there, and is then never placed
and counted in ``cut``. The flush words carry ``i_flush``, and these runs also
check one ``cut`` pulse for each frame that the cut drops,
``o_flush`` of every output word, ``o_out_sym`` of every output word against
the count of earlier words without flush flags, and that every ``o_next_sym``
is a frame start of the stream numbered without flush symbols.
``dropout_flip`` adds to the ``dropout_data`` run a bank flip as the commit
sequencer makes it, with the chain held when ``o_next_sym`` equals the start
of frame 9 after the flush, and checks that the new bank starts exactly at
that frame. Every other run checks that ``cut`` never pulses and that
``o_out_sym`` counts 8 symbols per word. Every check of an output word is
made in one clocked process, which then advances the word count, so the
result does not depend on the order in which the simulator runs processes
at a clock edge. The end-of-run counts are read between clock edges.
``bank_flip`` holds the chain with ``i_arm_hold`` when ``o_next_sym`` reaches
the start of frame 6, flips ``i_bank`` and releases the hold, as the commit
sequencer does, and checks that no frame is armed during the hold and that
every symbol from that start on carries the new bank.

``dropout_pad_end``, ``dropout_pad_near`` and ``dropout_pad_clear`` start the
dropout in the clock after the last real word, as the top level does, so that
C is the end of the first flush word. The real symbols at the low end of that
word are chosen so that the first padding symbol lies 2 symbols before the end
of a frame, 3 symbols after it or 4 symbols after it. The frame must carry
``aborted`` on its last symbol in both builds in the first run, in the gateway
build only in the second, and in neither in the third. The frame that starts at its end is
never placed, and the runs check the tags, events and relock as the other cut
runs do.


``freq_step`` steps the derotator frequency six times, inside a header, a
unique word and the data, as the frequency-locked loop does during pull-in.
The channel keeps its phase continuous across each step, and every word
carries the applied frequency at a step of 1.6 samples per half-symbol.
Every header must decode and match, so the run fails when the header engine
does not follow the applied frequency. ``header`` includes a header with a
spare bit set, which must count as a mismatch. ``slip_twice`` slips frames
3 and 4 by one symbol early and frames 7 and 8 by one symbol late, and each
of the four must be a slip. ``cancel_pending`` finds frame 0, misses frame 1
with a miss limit of 1 and finds frame 2 by search, while the header of
frame 0, which fails, is still outstanding. Its failure must come in the
acquisition of frame 2 (the run checks this order) and drop frame 2 with no
header event, after which frame 3 is found and locks.

``stop_pending`` and ``stop_active`` fail the header of the found frame 0
(frames of 640 and 620 symbols with a 32-symbol unique word) while the first
prediction is in its check window and the second waits in the check engine.
In ``stop_pending`` the search then finds frame 1 at the first prediction, so
the next chain's first start is the prediction that waits. In
``stop_active`` frame 0 is 24 symbols longer than the others, so the next
chain's first frame becomes active 8 symbols after the waiting one. Both
must lock on frame 1 with no unique-word miss. ``fade`` takes signal and
noise away from frames 4 and 5 and from the unique word and 8 header
symbols of frame 6 in lock, and requires three unique-word misses, two
header mismatches (the silent header decodes as information 0), one loss of
lock and a new lock on frame 7. ``freq_1pct`` runs a 64-symbol unique word
at a carrier offset of 1% of the symbol rate and requires no unique-word
miss, which the first prediction after the search counts when it is checked
with the estimate from before the search.

``cancel_overlap`` runs noiseless frames of 241 symbols (44-symbol unique
word 0x863E4FA97F, 101 data symbols) with one word every nine clocks and the
reset values of ``SYNC_THRESH`` and ``SYNC_CTRL``. The unique words of
frames 4 to 7 are silent, so lock is lost at the check of frame 7. A copy of
the unique word 122 symbols into frame 7 is found by the search, copies one
symbol early and one symbol late are placed from it as two slips, its header
fails, and the search finds frame 10, 119 symbols after the second slip and
while that slip's header is still open. The run requires this sequence of
decisions, four failed headers, two slips, one loss of lock, two lock gains
and lock at the end, no decision at the output stage after the symbols it
labels in either build, and that every frame from frame 10 on that leaves
within the run carries exactly the tags of an accepted frame (at least 10
frames). ``+into=N`` moves the false copy to N symbols into frame 7, and the
``runs_long`` lines ``cancel_overlap_into116`` and ``cancel_overlap_into124``
give up the header at other positions. From 126 symbols on, the cancel comes
too late for the search to take frame 10, and the run fails on the sequence
of decisions.

``refine_decide`` runs frames of 609 symbols (32-symbol unique word, 481 data
symbols) at 12 dB with a carrier offset of 0.004 turn per symbol. At this
length the check of a frame is decided within a few clocks of the refinement
from the header of the frame before, and the run requires at least one
flywheel decision in a clock in which w_hat takes a different value. The
model comparison of w_hat and the code bits then checks that the frame takes
the new value.

The ``dr9`` runs lock at 10 dB on four frames and then hold lock at 1 dB. They
accept unique-word misses in up to 1 + F / 100 of the F frames at 1 dB, as
allowed above, and require every frame to be placed, no slip, no header
failure and no loss of lock. ``+amp=A`` sets the rail amplitude of a symbol
(8,192 by default), and ``dr9_uw16_amp2048`` runs the 16-symbol case at
2,048, near the level of the full chain at 1 dB, and ``dr9_uw16_amp512`` at
512.

The ``lost`` runs lock on QPSK frames at 25 dB (32-symbol unique word
0x1ACFFC1D, 286 data symbols, no pilots) with the reset values of
``SYNC_THRESH`` and ``SYNC_CTRL``, and then take the frames away from where
the flywheel expects them. ``lost_fade`` replaces six frames by noise of the
signal's power and resumes the frames three symbols early. ``lost_late``
removes 49 data symbols from frame 6, so that every later target lies 49
symbols into a frame, inside its header. ``lost_format`` flips the bank to a
configuration with 519 data symbols, as the commit sequencer does, two and a
half frames before the frames change to that length. The tags after the
change are not compared with the frame-level model, but the synchronizer
model must agree throughout. Each run requires a loss of lock after the
change, a new lock, and at least three accepted frames in that lock.

The ``false_peaks`` runs feed 30,000 words of QPSK data at Es/N0 1 dB without
any frame, with the reset values of ``SYNC_THRESH`` and ``SYNC_CTRL``, and
count the changes from search to acquire against the input words that arrive
in the search state after the first 120. A run fails on more than one false
peak in 500 searched words, or when fewer than half of the words were searched.
A value of ``search_thresh`` can be tried with ``+search_thresh=HEX``.
``search_low`` runs the 16-symbol case at ``search_thresh`` 0x5000, where
several candidates of one word pass, and compares every hit and placement
with the model instead of counting false peaks (it requires at least 20 hits).

.. list-table:: Measured results
   :header-rows: 1

   * - Run
     - Result
   * - ``dv/unit/sync``, every line of ``runs`` (61 runs)
     - all pass, with no mismatch of w_hat, code bits or flywheel outputs
   * - ``dv/unit/sync`` ``cancel_overlap``
     - pass, the header of the second slip is given up, and the 16 frames
       from frame 10 on leave accepted
   * - ``dv/unit/sync`` ``refine_decide``
     - pass, 5 flywheel decisions in a clock in which w_hat changed
   * - ``dv/unit/sync`` ``dropout_pad_end``, ``dropout_pad_near`` and
       ``dropout_pad_clear`` on the RTL and model without the flush rule
     - the first two fail on the missing ``aborted`` (both builds, and the
       gateway build), the third passes
   * - ``dv/top/gateway`` every ``ctrl_dropout`` run of ``runs_ctrl``
     - pass, and ``ctrl_dropout_inflight_uw21`` leaves the last frame before
       the stop aborted (its last symbol is a padding symbol)
   * - ``dv/top/gateway`` ``ctrl_dropout_inflight`` at 2,400 Mbaud with the
       stop at symbols 14 to 32 (binary run by hand)
     - the last frame ends on padding for stops 14 to 21 and is aborted,
       and 5 or 12 real symbols follow it for stops 22 to 32, so no stop at
       this rate ends a frame 1 to 4 symbols before the padding
   * - ``dv/top/gateway`` ``ctrl_dropout_inflight_near`` (1,200 Mbaud, stop at
       symbol 12)
     - pass, 3 real symbols follow the last frame before the padding and the
       frame leaves aborted, in agreement with the model. A build without the
       flush rule also passes this run, with the frame clean, because the one
       padding point reaches only the outermost tap
   * - ``dv/unit/sync`` ``lost_fade``, ``lost_late``, ``lost_format``
     - pass, one loss of lock after the change (after 5, 1 and 2 slips and
       1, 5 and 4 failed headers) and at least 26 accepted frames in the
       new lock
   * - ``dv/unit/sync`` ``false_peaks_uw16``, ``false_peaks_uw24``,
       ``false_peaks_uw64`` (1 dB, ``search_thresh`` 0xCC00)
     - 25 false peaks in 28,010 searched words (one in 1,120), none in 29,881
       and none in 29,881
   * - the same runs with ``+search_thresh=c800``, ``c000`` (16 symbols)
     - one false peak in 590 and in 330 searched words
   * - ``dv/unit/sync``, every line of ``runs`` built with line coverage
       (``dv/scripts/coverage.sh`` on ``dv/unit/sync`` alone)
     - all pass, 98.9% of lines and 97.3% of branches of the ``rtl/`` files
       it compiles, after the exclusion list
   * - ``dv/unit/sync`` ``runs_long``: ``dr9_uw16_long``, ``dr9_uw16_long_seed2``,
       ``dr9_uw16_long_amp2048``, ``dr9_uw32_long``, ``dr9_uw64_long`` (480
       frames at 1 dB each)
     - pass, no header failure, no lost frame
   * - ``dv/top/telemetry`` ``acquire`` (6 dB, 200 ppm, 1% carrier offset)
     - pass, timing lock at 1,790 symbols, carrier lock at 17,634 symbols
       (requirement 20,000)
   * - ``dv/top/telemetry`` ``pullin_pos``, ``pullin_neg`` (2% carrier offset)
     - pass, carrier lock at 18,650 and 19,790 symbols
   * - ``dv/top/telemetry`` ``qpsk``, ``qpsk_uw16``, ``frames_8psk``,
       ``slip_8psk``, ``ctrl_dropout``, ``ctrl_commit``, ``ctrl_random_3``
     - pass
   * - ``dv/top/telemetry`` ``ctrl_sync_lock_fade``, ``ctrl_sync_lock_format``,
       ``ctrl_sync_lock_late`` (reset ``SYNC_THRESH`` and ``SYNC_CTRL``)
     - pass, one loss of lock each (after 4, 6 and 0 slips and 1, 4 and 5
       failed headers), then three clean frames begun after the change
   * - ``dv/top/telemetry`` ``dr9_uw16`` (80,000 symbols at 1 dB)
     - pass, 40 frames out, none lost or unmatched, no header failure, BER
       0.152 dB from theory (0.078 and 0.121 dB in ``dr9_uw32`` and
       ``dr9_uw64``)
   * - ``dv/top/telemetry`` ``reset``, ``backpressure``, ``qpsk_pilots``,
       ``dr7``, ``ctrl_rate_150m_k2``, ``ctrl_reset``
     - pass
   * - ``dv/top/telemetry`` ``dr9_uw16_long`` (10^6 symbols at 1 dB, long list)
     - pass, 489 frames out, none lost or unmatched, no header failure, BER
       0.177 dB from theory
   * - ``dv/top/gateway`` ``dr9_uw16_long`` (10^6 symbols at 1 dB, long list)
     - 489 frames out, none lost or unmatched, no header failure, fails on a
       BER 0.212 dB from theory (limit 0.2 dB)
   * - ``dv/top/gateway`` ``acquire``
     - pass, timing lock at 7,211 symbols, carrier lock at 18,014 symbols
   * - ``dv/top/gateway`` ``pullin_pos``, ``pullin_neg``
     - pass, carrier lock at 20,170 symbols in both
   * - ``dv/top/gateway`` ``qpsk``, ``qpsk_uw16``, ``frames_8psk``,
       ``ctrl_dropout``, ``ctrl_commit``, ``ctrl_random_3``
     - pass
   * - ``dv/top/gateway`` ``dr9_uw16`` (80,000 symbols at 1 dB)
     - pass, 40 frames out, none lost or unmatched, no header failure, BER
       0.162 dB from theory (0.092 and 0.117 dB in ``dr9_uw32`` and
       ``dr9_uw64``)
   * - ``dv/top/telemetry`` ``ctrl_random_2`` (long list)
     - fails, segment 2 (16-symbol unique word, 8PSK) delivers one frame that
       matches no transmitted frame, cause not found
   * - ``dv/top/gateway`` ``ctrl_acquire_fail_pending`` (segment 1 of
       ``ctrl_random_8`` without events)
     - pass (stopped on ``a_check_loaded_in_time`` before the check engine was
       emptied on a stop)
   * - ``dv/top/gateway`` ``ctrl_random_8``, segments 1 to 3 run alone with
       ``+segment``
     - the assertion no longer fires and the synchronizer boundary agrees with
       its model, segment 2 passes, and segments 1 and 3 fail on one 32APSK
       frame after a dropout with 22 and 48 bit errors (as
       ``ctrl_dropout_16apsk_errors``)
   * - ``dv/top/telemetry`` ``ctrl_dropout_short_frame``,
       ``ctrl_short_frame_no_dropout``, segment 0 of ``ctrl_random_4`` in both
       builds (2-symbol data fields)
     - fail with frames whose two data symbols carry bit errors, also without
       a dropout, while the synchronizer boundary agrees with its model except
       for header code bits, which are reported only
   * - ``dv/top/telemetry`` every line of ``runs`` and ``runs_ctrl`` (78 runs)
     - all pass
   * - ``dv/top/gateway`` every line of ``runs`` and ``runs_ctrl`` (97 runs)
     - 93 pass, and the four ``ctrl_acquire_drawn`` runs of the known-issues
       list fail on bit errors after acquisition with no mismatch at the
       synchronizer boundary
   * - ``dv/top/gateway`` ``ctrl_fade_eq_relock_rand_s2`` and
       ``ctrl_level_step_m30_8psk_sps3p7`` (long list)
     - pass, with no mismatch at the synchronizer boundary

The top-level runs were made with ``RUN_ONLY`` on ``dv/scripts/run_unit.sh``,
or with the run's binary and arguments and ``+segment``. The coverage figures
and the rows of ``pullin_neg``, ``reset``, ``backpressure``, ``qpsk_pilots``,
``dr7``, ``ctrl_rate_150m_k2``, ``ctrl_reset`` and ``ctrl_random_2`` were
measured before the refinement over the header was added and have not been
repeated. The two ``dr9_uw16_long`` runs were made by running the binary of
the ``RUN_ONLY`` build with the arguments of their ``runs_long`` line. No
other top-level run is listed here.
