Equalizer (rdm_eq)
==================

The equalizer is a 16-tap complex FIR filter on the T/2 points of the gateway
words. It sits between the feedforward and the tracking sections of the carrier
recovery and produces the 8 symbols of a word in one clock. The taps start as a
centre tap, adapt blind with the constant-modulus algorithm (CMA) and then with
decision-directed LMS (DD). They are updated once per word from the gradient
summed over the word's symbols, through a delayed-LMS pipeline of 22 words. The
telemetry build has no equalizer.

The equalizer is specified for the group delay of the interface specification
(a first-order all-pass with a coefficient of up to 0.3) and for a two-path
echo of up to 0.2 of the main path at a delay of up to 1.5 symbols. From the
start taps, with the reset values of ``EQ_CTRL`` and without noise, the chain
reaches 45.73 dB of MER with QPSK on the all-pass of 0.3 within 25,900 symbols
of reset (``eq_gd_qpsk``, DD after the first frame), and 34.26 dB with 32APSK
on the echo of 0.2 at 1.5 symbols and 0.7 rad within 35,100 symbols
(``eq_echo_32apsk``, DD after 5 frames). Both figures are measured over the
last 3 frames of the runs. No MER target is stated for the echo, and 32APSK
stays below 38 dB on it.

The unit is built from the following files.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``rdm_eq``
     - point history, tag delay, output, events, status
   * - ``rdm_eq_filter``
     - valid chain and saturation count of the 8 outputs
   * - ``rdm_eq_filter_sym``
     - products, adder tree and rounding of one output symbol
   * - ``rdm_eq_error``
     - CMA and DD errors, the slicer, the error select
   * - ``rdm_eq_phasor``
     - table phasor of the tracking phase
   * - ``rdm_eq_update``
     - point delay, error store, step size, tap readback select
   * - ``rdm_eq_update_tap``
     - gradient, accumulator and rounded readback of one tap
   * - ``rdm_eq_ctrl``
     - lock gating, restarts, mode, DD switch, write enable
   * - ``rdm_eq_uw``
     - unique-word check of the equalized output
   * - ``rdm_eq_pkg``
     - widths and local types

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
     - ``eq_cfg_t``
     - mode, freeze, restart, step sizes, CMA radius, MER threshold, tap select
   * - ``i_frame_cfg``
     - in
     - 2 x ``frame_cfg_t``
     - banks, selected per symbol by its ``bank`` tag
   * - ``i_demap_cfg``
     - in
     - ``demap_cfg_t``
     - ring ratios for the slicer
   * - ``i_timing_lock``, ``i_frame_lock``
     - in
     - 1 bit each
     - timing and frame lock levels
   * - ``i_level_steady``
     - in
     - 1 bit
     - both gain loops ahead of the equalizer (the front end's AGC and the
       matched filter's in-band gain) are near their targets now
   * - ``i_level_mark``
     - in
     - 1 bit
     - with ``i_valid``, the word was received while ``i_level_steady`` was
       low (``o_ff_level_mark`` of the carrier recovery)
   * - ``i_mer_sig``, ``i_mer_err``, ``i_mer_done``
     - in
     - ``CNT_W`` bits, 1 bit
     - MER sums and their update pulse from the demapper
   * - ``i_dropout``
     - in
     - ``dropout_t``
     - input dropout, ``active`` stops adaptation (``start`` is not used)
   * - ``i_loss_mark``
     - in
     - 1 bit
     - with ``i_valid``, the word is the first received after a loss of
       frame or timing lock (``o_ff_loss_mark`` of the carrier recovery)
   * - ``i_track_phase``
     - in
     - 16-bit signed
     - phase of the tracking section, 2^16 is one turn
   * - ``i_valid``, ``i_pts``
     - in
     - 1 bit, 16 x ``sym_t``
     - a word of T/2 points, at most one per clock
   * - ``i_tags``, ``i_beats``
     - in
     - 8 x ``sym_tag_t``, ``BEATS_W`` bits
     - tags and beat count of the word
   * - ``o_valid``, ``o_syms``
     - out
     - 1 bit, 8 x ``sym_t``
     - a word of equalized symbols
   * - ``o_tags``, ``o_beats``
     - out
     - as the inputs
     - tags and beats of the output word, unchanged
   * - ``o_stat``
     - out
     - ``eq_stat_t``
     - DD state, adapting, frozen, selected tap
   * - ``o_evt``
     - out
     - ``eq_evt_t``
     - restart pulses and saturation counts per clock

Formats
-------

Points and symbols are ``sym_t`` with unit constellation amplitude at 4,096
(2^-12 per LSB). A tap is complex with 16-bit rails and 14 fraction bits, so
16,384 is 1.0. Each tap rail is the top half of a 32-bit signed accumulator
``A`` with 30 fraction bits, ``c = A >>> 16`` (floor). Errors used by the
update are 12-bit signed with 10 fraction bits (range -2 to +2). ``>>>`` is an
arithmetic shift (floor), and sat_n clamps to the n-bit signed range.

Filter
------

The points form one stream, ``p[16 n + i] = pts[i]`` of word ``n`` (``n`` = 0
for the first word after reset). Symbol ``s`` of word ``n`` has its on-time
point at ``m = 16 n + 2 s``. Its output is

``S = sum over k = 0 to 15 of c_k p[m + 8 - k]``

``y = sat16((S + 2^13) >>> 14)``, per rail

with the complex product ``(pr cr - pi ci) + j (pr ci + pi cr)`` formed exactly,
so ``S`` is exact (37-bit). Tap 8 multiplies the on-time point, taps 0 to 7
the 8 later points and taps 9 to 15 the 7 earlier points. Points before the
first word after reset are 0. The start taps are ``c_8 = 1.0`` and 0
elsewhere (``A_8.re = 2^30``), which passes the on-time points unchanged.

Because symbol 7 needs 8 points of the following word, word ``n`` is
filtered when word ``n + 1`` arrives. With ``T`` the cycle in which word
``n + 1`` is on the inputs, word ``n`` leaves on the outputs in cycle ``T + 8``
(``EQ_LAT``) with its own tags and beats. The first word after reset leaves
when the second arrives, and the last word of a burst waits for the next word
(the flush words of the compactor provide it after a dropout). The filter reads
the taps as they are in cycle ``T + 1``.

Pipeline timing
---------------

All cycles below are relative to ``T`` of the word. ``i_cfg`` (except
``tap_sel``), ``i_timing_lock``, ``i_frame_lock``, ``i_level_steady`` and
``i_dropout.active`` are registered once, so a rule that reads one of them "as
registered in cycle ``c``" uses its value on the port in cycle ``c - 1``.
Both locks on the ports are taken as 1 from the cycle after one with
``i_timing_lock`` and ``i_frame_lock`` both high up to the first cycle with
``i_valid`` high after the cycle with ``i_valid`` and ``i_loss_mark`` high, and
as 0 in that cycle whatever the ports are. The words received before a loss of
lock, which are still on their way to the unit, are therefore treated as in
lock, and the restart on the falling edge comes with the word that follows the
marked word, also when the locks are back by then. A fade, missed unique words
and a dropout all end the locks this way.
The marked word is the compactor's partial word, which can still hold the last
symbols of a frame received whole, and a word is filtered only when the next
word arrives. The restart therefore waits for that next word, so the marked
word is filtered with the taps that the frame was received under. ``i_mer_*``,
``i_frame_cfg``, ``i_demap_cfg``, ``i_track_phase``, ``i_level_mark`` and
``i_cfg.tap_sel`` are used as they are on the ports.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - T + 1
     - point window registered, taps read, the word is filtered
   * - T + 2 to T + 7
     - products, complex sums, four adder levels
   * - T + 7
     - ``i_track_phase`` read for the phasor ``w``
   * - T + 8
     - ``o_valid``, ``o_syms``, ``o_tags``, ``o_beats``, modulation read from
       ``i_frame_cfg``
   * - T + 10
     - ``cma_radius`` read (as registered)
   * - T + 11
     - rotated symbol on the slicer input
   * - T + 13
     - decision from the slicer (``SLICER_LAT`` 2)
   * - T + 16
     - DD state read, the error is stored
   * - T + 17
     - error available to the gradient

A word is filtered in cycle ``F = T + 1``, so the words of a stream are
filtered in increasing cycles ``F_0 < F_1 < ...``, at most one per clock. The
gradient of word ``n`` does not move on with the clock but with the words
filtered after it:

.. list-table::
   :header-rows: 1

   * - cycle
     - step for word ``n``
   * - ``F_(n+16)``
     - error and points of word ``n`` taken, gradient products
   * - ``F_(n+17)`` to ``F_(n+20)``
     - complex sums, three adder levels
   * - ``F_(n+21)``
     - step size read (as registered), accumulators written at the end of
       the cycle when the write is allowed (Update)

The filter of word ``n + 22`` is the first to read taps that hold the update
of word ``n``, and the filter of word ``n + 21`` reads them without it, at any
word rate. The delayed-LMS delay is therefore exactly 22 words. The error of
word ``n`` is ready in cycle ``F_n + 16``, which is never later than
``F_(n+16)`` because at most one word is filtered per clock. A gradient waits
in the pipeline while no word is filtered, so the last 21 updates of a burst
are made when the words of the next burst (or the flush words of the compactor)
are filtered.

Errors
------

Each symbol has an error ``e`` (12-bit rails, 2^-10 per LSB). Symbols whose
field is ``FLD_UW``, ``FLD_HDR``, ``FLD_PILOT`` or ``FLD_DATA`` adapt. Every
other symbol (``FLD_NONE``, ``FLD_DROP``) has ``e = 0``.

CMA error, with ``R`` = ``cma_radius`` (UQ4.12, the ratio E|s|^4 / E|s|^2 of
the constellation, 4,096 for unit-amplitude PSK) for ``FLD_DATA`` and 4,096 for
every other field:

#. ``q = y.re^2 + y.im^2`` (unsigned, exact)
#. ``d = (q >> 12) - R`` (21-bit signed, exact)
#. ``e = sat12((y d + 2^13) >>> 14)`` per rail

Unique-word, header and pilot symbols have unit modulus, so their CMA radius is
4,096 whatever the data constellation. With the data radius on them, frames of
few data symbols pull the gain toward the APSK radius. With 16 data symbols in
a frame of 176, noiseless 32APSK in ``EQ_AUTO`` gave the same 44 bit errors in
300 frames as in ``EQ_CMA``, so it never reached the DD switch, and ``EQ_DD``
gave none (``gateway/ctrl_random_32apsk_data16``). ``EQ_RADIUS`` is therefore
the radius of the data alone.

DD error, with the phasor ``w`` of the tracking phase:

#. ``z = ((y.re w.re + y.im w.im) + 2^13) >>> 14`` and
   ``((y.im w.re - y.re w.im) + 2^13) >>> 14``, 17-bit, exact
#. the slicer input is ``sat16(z)``, with the modulation of the symbol's bank
   (``i_frame_cfg[bank].modulation``) for ``FLD_DATA`` and QPSK for every other
   field, because unique-word, header and pilot symbols are QPSK points
#. ``u = z - dec`` (18-bit, exact), where ``dec`` is the decision of
   ``rdm_slicer`` (the nearest point of the demapper's constellation)
#. ``e = sat12(((u.re w.re - u.im w.im) + 2^15) >>> 16)`` and
   ``sat12(((u.im w.re + u.re w.im) + 2^15) >>> 16)``

So the decision is made on the symbol as the tracking section will see it, and
the error is turned back by the same phase. The error used is the DD error when
the DD state (below) holds in cycle T + 16 and the CMA error otherwise, and the
word keeps this choice for its step size. The
ring ratios reach the slicer directly. The modulation, the ring ratios and
``cma_radius`` are expected to change only while the unit does not adapt, or
through the bank of the next frame.

Phasor
------

``w`` (16-bit rails) is ``2^14 (cos theta, sin theta)`` with
``theta = 2 pi phase / 2^16``, rounded to 1/1,024 of a turn and read from a
quarter-wave table. With ``phase`` the value of ``i_track_phase`` in cycle
T + 7, taken as unsigned 16-bit:

#. ``c = ((phase + 32) mod 2^16) >> 6``, ``q = c >> 8``, ``m = c mod 256``
#. ``C = round(2^14 cos(2 pi m / 1024))``, ``S = round(2^14 sin(2 pi m / 1024))``
   (``round`` is floor of the value plus one half)
#. ``w`` is ``(C, S)``, ``(-S, C)``, ``(-C, -S)`` or ``(S, -C)`` for ``q`` = 0
   to 3

This is the phasor with which the tracking section turns a word, and the phase
is the angle that it removes, that is, it turns its input by minus this phase.
``z`` is therefore the symbol that the tracking section will slice. The phase is
read one clock before the word leaves the equalizer, so the tracking section
takes the word with the phase that was used, apart from corrections made in
that one clock.

Update
------

For tap ``k`` the gradient over the word's 8 symbols is

``G_k = sum over s of e_s conj(p[16 n + 2 s + 8 - k])``

with ``G.re = sum (e.re p.re + e.im p.im)`` and
``G.im = sum (e.im p.re - e.re p.im)``, exact in 32 bits. With ``shift`` =
``dd_shift`` when the word's error was DD and ``cma_shift`` otherwise, each
rail of each accumulator becomes

``A = sat32(A - ((16 G) >>> shift))``

which is LMS with step ``2^-(4 + shift)`` on the T/2 points. Every accumulator
rail that saturates adds one to ``o_evt.tap_sat``.

The write of word ``n`` is made at the end of cycle ``F_(n+21)`` when both
hold:

- adaptation is allowed in that cycle: timing lock, frame lock, a settled
  level, no ``i_dropout.active``, ``freeze`` low and ``mode`` not ``EQ_OFF``,
  all as registered in the cycle,
- no restart, no reset and no cycle without a settled level happened from
  ``F_n`` to ``F_(n+21)``, so the word was filtered with the taps that it
  updates and on a settled input level.

The level is settled in a cycle when the registered ``i_level_steady`` is high
and none of the last 1,024 words that arrived before that cycle
(``LEVEL_SETTLE_LOG2`` 10) had ``i_level_mark`` set. The mark is given at the
synchronizer's input while ``i_level_steady`` is low, and it travels with the
word through the synchronizer and the feedforward section, so the count starts
from the words that the unit filters. The gains are still moving when their
level flags clear, for longer at lower symbol rates and behind more halfband
stages, and CMA or DD adapted on such words can settle on a wrong solution.
Counting in words keeps the wait in step with the symbol rate. The flag itself
stops the writes as soon as it falls, long before the first marked word
arrives, because the words that reach the synchronizer just after a level step
were received before the flags could respond and carry no mark.

Otherwise the word's gradient is dropped, never postponed. The second condition
is kept as a count of the words filtered in cycles after the last restart,
reset or cycle without a settled level, which saturates at 21. The write needs
the count at 21 before the word of the write cycle is added, so words ``n`` to
``n + 21`` were all filtered after the restart. ``o_stat.adapting`` shows that
a write made in the cycle would be allowed (the adaptation condition, no
restart in the cycle, and at least 21 words filtered after the last restart),
``o_stat.frozen`` shows ``freeze``.

Modes and restarts
------------------

.. list-table::
   :header-rows: 1

   * - ``mode``
     - error
     - taps
   * - ``EQ_CMA``
     - CMA
     - adapt
   * - ``EQ_DD``
     - DD
     - adapt
   * - ``EQ_AUTO``
     - CMA, then DD once the switch below is made
     - adapt
   * - ``EQ_OFF``
     - CMA (not used)
     - held at the start taps in every cycle, so the output is the on-time
       point

In ``EQ_AUTO`` a DD flag is set when ``i_mer_done`` is high in a cycle ``c``
with the frame lock as registered in ``c`` high, and
``i_mer_err << mer_shift <= i_mer_sig`` in that cycle (an exact comparison,
``mer_shift`` as registered in ``c``). The flag is then 1 from cycle
``c + 3``, unless cycle ``c + 2`` has a restart or a ``mode`` other than
``EQ_AUTO``. The flag is 0 in every cycle after one with a restart or a
``mode`` other than ``EQ_AUTO``. The DD state is ``mode == EQ_DD`` or
``mode == EQ_AUTO`` with the flag set, and ``o_stat.dd`` shows it. A threshold ``mer_shift`` of ``m``
switches at a MER of at least 3.01 m dB.

A restart in cycle ``c`` loads the start taps (visible in ``c + 1``), clears
the DD flag, pulses ``o_evt.restart`` in ``c + 1`` and drops the gradients of
every word filtered in or before ``c`` (Update), so no gradient formed with the
old taps reaches the new ones. A write due in cycle ``c`` itself is dropped.
A restart is caused in cycle ``c`` by any of:

- ``restart`` as registered in ``c`` is 1 and was 0 in ``c - 1``,
- the timing lock or the frame lock as registered in ``c`` is 0 and was 1 in
  ``c - 1``,
- a failed unique-word check decided in ``c - 1`` (below), which also pulses
  ``o_evt.uw_restart`` in ``c + 1``,
- a CMA state that has lasted too long (below).

While either lock is low nothing adapts, so the taps stay at the start until
both are back.

A CMA solution can settle with a MER below the DD switch. When it is a symbol
early or late, the unique-word check (below) restarts it at its second unique
word, but any other such state would last for good.
In ``EQ_AUTO`` the unit therefore counts the cycles in which a word is filtered
and the write is allowed (the condition that ``o_stat.adapting`` shows) while
the DD flag is 0. The count is cleared in every cycle after one with a restart,
a ``mode`` other than ``EQ_AUTO`` or the DD flag set, and saturates at 16,384
(``CMA_LIMIT_LOG2`` 14). When ``i_mer_done`` is high in a cycle ``c`` with the
frame lock as registered in ``c`` high and
``i_mer_err << mer_shift > i_mer_sig`` (the window fails the switch), and the
count in cycle ``c + 2`` is 16,384, cycle ``c + 2`` is a restart. It pulses
``o_evt.restart`` like any other restart and is counted in ``CNT_EQ_RESTART``.
A freeze or an unsteady level stops the count without clearing it.

The bound is at least four times the longest normal CMA acquisition measured
(table below). At an Es/N0 too low for the DD switch the unit stays in CMA
by design, and then restarts once every 16,384 adapted words or a little
more. The gateway runs ``dr9_long``, ``dr9_uw16_long`` and ``dr9_uw64_long``
(QPSK at 1 dB, 1,000,000 symbols) restart this way about every 20,000 clocks,
and their losses from the theoretical BER are 0.132, 0.187 and 0.096 dB,
against 0.130, 0.186 and 0.095 dB without the bound.

.. list-table::
   :header-rows: 1

   * - run
     - words from lock (or from the settled level) to the DD switch
   * - unit ``auto_apsk_reset_values`` (32APSK, echo 0.3, 35 dB, reset values)
     - 1,738
   * - unit ``auto_apsk_data16`` (16 data symbols a frame)
     - 3,738
   * - unit ``level_block`` (after the level settles)
     - 1,574 adapted, from word 1,847 to word 4,686 less the 1,265 words
       blocked around the loud burst
   * - gateway ``eq_echo_32apsk`` (DD after 5 frames)
     - fewer than 3,974, the words of the whole run
   * - gateway ``eq_gd_qpsk`` (DD after the first frame)
     - fewer than 2,830, the words of the whole run

An unsettled input level only blocks the writes. It
does not restart the unit, neither when it starts nor when it ends, and the DD
flag is kept. The taps then hold what was learnt on a settled level, and a
converged DD equalizer is not thrown away for a level change alone. After a
fade long enough to end the locks, the restart on the lock edge has already
loaded the start taps, and the writes wait for the level as well as the locks.

Register settings
-----------------

The reset value of ``EQ_CTRL`` is 0x0006_9A00: ``EQ_AUTO``, ``cma_shift`` 10,
``dd_shift`` 9 and ``mer_shift`` 6. Software only has to write ``cma_radius``
for 16APSK and 32APSK, because the reset value 4,096 suits QPSK and 8PSK.

- ``mer_shift`` 6 switches to DD at a MER of 18.1 dB. The 32APSK eye of
  ``eq_echo_32apsk`` (echo 0.2) measures about 14 dB before equalization, and
  DD started there settles on wrong decisions. CMA passes 18 dB on that
  channel within 5 frames. At a lower MER the unit stays in CMA, which suits
  QPSK and 8PSK at low Es/N0. For 32APSK below about 20 dB Es/N0 software
  lowers ``mer_shift``.
- ``cma_shift`` 10 is a CMA step of 2^-14. The QPSK BER at 1 dB Es/N0 is then
  0.16 dB from theory in ``dr9_uw64``, against 0.20 dB with a step of 2^-12.
  A step of 2^-13 gives one bit error during the first frames of
  ``qpsk_uw16``, and a step of 2^-8 does not converge on 32APSK.
- ``dd_shift`` 9 is a DD step of 2^-13. The range of ``dd_shift`` is 5 to 15,
  as bounded below.

The DD loop closes through the delay of 22 words: the taps that filter word
n + 22 are the first to hold the gradient of word n. Near convergence each
eigenmode of the tap error therefore follows

``v(n + 1) = v(n) - g v(n - 21)``, with ``g = 8 * 2^-(4 + dd_shift) * lambda``,

where 8 is the symbols per word and lambda an eigenvalue of the 16 x 16
correlation matrix of the T/2 points at unit constellation amplitude. This
recursion is stable only for ``g < 2 sin(pi / 86) = 0.0730``. The largest
eigenvalue is bounded by the peak of the power spectrum of the T/2 points.
The signal fills about half of the T/2 band, so the peak is about 2 on a flat
channel and about 2.9 with the 0.2 echo of ``eq_echo_32apsk``
((1 + 0.2)^2 times 2). The largest stable lambda is:

.. list-table::
   :header-rows: 1

   * - ``dd_shift``
     - step
     - g / lambda
     - largest stable lambda
   * - 2
     - 2^-6
     - 0.125
     - 0.58
   * - 3
     - 2^-7
     - 0.0625
     - 1.17
   * - 4
     - 2^-8
     - 0.0313
     - 2.34
   * - 5
     - 2^-9
     - 0.0156
     - 4.67

``dd_shift`` 4 is therefore stable on a flat channel but not with the echo,
and 5 is the smallest value with margin for both. Values from 5 up only slow
the DD loop, and at 15 (a step of 2^-19) the taps stay close to where CMA left
them. The run ``ctrl_dropout`` of the gateway, with ``EQ_CTRL`` set by the
``+eq_ctrl`` option to each ``dd_shift`` from 0 to 9, delivers damaged frames around R1 for 0 to 3 and clean
frames from 4 on. The run ``ctrl_r1_sweep`` checks R1 for every value from 5 to
15 with the unit in DD when the input stops.

Bit errors around R1 with ``dd_shift`` 7 or 8 appear only with
``CARRIER_CTRL.amp_enable`` 1, the gateway reset value of earlier releases.
Two gain controls then act on the same symbols: the feedforward section gives
each reference block its own gain, and the DD loop sets the gain too. With
normalization turned on by the ``+carrier_ctrl=20000003`` option, the runs
``ctrl_dropout_dd7`` and ``ctrl_dropout_dd8`` (``ctrl_dropout`` at those steps)
deliver frames with 4 bit errors each, while ``ctrl_dropout`` at ``dd_shift`` 9
stays clean, and so does ``ctrl_r1_sweep`` at every step, whose R1 comes
without the dropouts before it. Only the larger DD steps turn the two gain
controls into bit errors, and the runs were not analysed further. With
``amp_enable`` 0, now the gateway reset value, ``ctrl_dropout`` is clean for
every ``dd_shift`` from 4 to 9.

The unit relies on the carrier recovery's feedforward section leaving the gain
alone in the gateway build (``CARRIER_CTRL.amp_enable`` 0, its reset value in
that build). With amplitude
normalization on, every reference block applies its own gain, and under ISI
the unique word and the pilot blocks measure different amplitudes, so the
equalizer sees a gain step at each reference and ends at 27.6 dB on
``eq_echo_32apsk`` instead of 33.9 dB. In ``EQ_OFF`` nothing then sets the
gain, so software turns ``amp_enable`` on when it turns the equalizer off.

Unique-word check
-----------------

An equalizer in DD or CMA can settle with its main tap one or more symbols
away from the centre, and then emits a clean constellation one symbol early
or late.
The synchronizer decodes headers before the equalizer, so it cannot see this.
The unit correlates every unique word at the equalizer output against the
known symbols, at the tagged position and one symbol either side.

The frame index ``k`` of an output symbol is 0 on a ``sof`` symbol and counts
up from there (it stops at 127). For a symbol with field ``FLD_UW`` and
``k < uw_len`` of its bank, ``v(j)`` is ``sqrt(2) y conj(s_j)`` for the known
unique-word symbol ``s_j`` of the frame format, formed with adds only:
``U = y.re + y.im``, ``V = y.im - y.re``, ``v = (U, V)`` for even ``j`` and
``(V, -U)`` for odd ``j``, negated when ``uw[j]`` is 1. Over the symbols of
one unique word, with terms that fall outside 0 to ``uw_len - 1`` left out,
the unit sums

``C0 = sum v(k)``, ``Cm = sum v(k - 1)``, ``Cp = sum v(k + 1)``

in 24-bit arithmetic, where ``v(j)`` always uses the output ``y`` of the
symbol at ``k``. So ``Cm`` sums ``y(k) conj(s_(k-1))`` over ``k`` = 1 to
``uw_len - 1`` and ``Cp`` sums ``y(k) conj(s_(k+1))`` over ``k`` = 0 to
``uw_len - 2``. The sums restart with every word that holds a ``sof``. A check
is made at the word that holds the symbol with ``k = uw_len - 1``, provided a
``sof`` was seen since the last check or reset. Each sum is reduced to
``C >>> 8`` (16-bit) and squared per rail. The check fails when
``|Cm|^2 > |C0|^2`` or ``|Cp|^2 > |C0|^2``, which happens when the output is
one symbol late or early. It also fails for an offset of a half symbol that
moves more energy to a neighbour than to the tagged position. The decision is
made in cycle T + 18 of the word that holds the last unique-word symbol, and
it counts only when the write condition of the update holds in that cycle, in
CMA as in DD. The check compares magnitudes only, so the free phase of a CMA
solution does not affect it. In the DD state a failure is a restart in cycle
T + 19. In CMA it is a restart only when the check counted before it (with no
restart or ``EQ_OFF`` cycle between) failed too, and otherwise it is only
remembered. A single check fails now and then on noise at low Es/N0, where
the unit stays in CMA, and a restart there would throw away a good solution
and turn the output phase under the tracking loop. A CMA solution a symbol
off fails every check, so it restarts at its second unique word. The check
needs a unique word whose bit pattern has a low autocorrelation at lag one.

Fades with valid held high
--------------------------

A fade that keeps ``i_valid`` high gives the equalizer noise. While the locks
hold, the taps follow the noise and may drift. When the lock detectors
respond, the restart on the marked word loads the start taps after the last
word received before the loss, and adaptation waits until both locks are
back. When the synchronizer rides out
the fade on its flywheel, the frame lock never falls, headers still decode
before the equalizer, and the equalizer can reconverge one symbol off. The
first unique word checked after that restarts the unit, CMA starts again from
the centre tap, and the frames after it carry correct symbols. A
unique word checked during the fade itself usually fails too, so the restart
often comes before the signal returns (``fade_r2`` below). The data of a
frame whose unique word fails the check while the signal is present is not
marked, because its tags and beat count were fixed before the equalizer, so
that one frame can leave with poor LLRs.

A silent fade that outlasts the gain hold of the interface specification lets
both gain loops wind up, and the signal returns far above the target level
while the locks come back. The words received until the gains are back near
their targets carry the level mark, and the level is settled only 1,024 words
after the last of them, so the unit, already at the start taps from the
restart on the lock edge, starts CMA only on a settled level. A level step up
after a long hold at a low level is handled in the same way. Should CMA still
settle a symbol off, the unique-word check restarts it within two frames, and
should it settle below the DD switch otherwise, the bound on the CMA state
(Modes and restarts) restarts it.

Events and status
-----------------

``o_evt.acc_sat`` in cycle ``c`` counts the saturated rails of the word on
``o_syms`` in cycle ``c - 1`` (at most 16) and of the errors stored in cycle
``c - 2``, which is cycle T + 16 of their word. An error
counts only for an adapting symbol, and only the saturations of the error in
use: the two rails of the CMA error, or the two rails of the DD error plus the
two rails of the slicer input. ``o_evt.tap_sat`` in cycle ``c`` counts the
accumulator rails that saturated in the write at the end of cycle ``c - 2``.
``o_evt.restart`` and ``o_evt.uw_restart`` are one-cycle pulses.

``o_stat.dd``, ``o_stat.adapting`` and ``o_stat.frozen`` in cycle ``c`` show
the DD state, the write condition of the update and ``freeze`` (as registered)
of cycle ``c - 1``. ``o_stat.tap`` in cycle ``c`` is the tap selected by
``i_cfg.tap_sel`` on the port in cycle ``c``, taken from the accumulators as
they were in cycle ``c - 1`` and rounded to ``sym_t``,
``sat16((A + 2^15) >>> 16)`` per rail. A write of ``EQ_TAP_SEL`` is therefore
seen in ``EQ_TAP`` from the clock after the write, as the register chapter
states. In the first cycle after reset ``o_stat.tap`` shows the start taps.

Reset
-----

The reset is synchronous and active low. It clears the point history to zero,
the valid bits, the accumulators to the start taps, the DD flag, the registered
control inputs (the registered fields of ``i_cfg`` read as all zero in the
first cycle after reset), the status and events, the rounded copy of the taps
for ``o_stat.tap``, the write and read indices of the error store, the
unique-word index (``k`` restarts at 127, so no check is made before the next
``sof``), the count of words adapted in CMA and the count of words filtered
since the last restart, so the first 21 words filtered after reset make no
write. The registered ``i_level_steady`` reads as 0 in the first cycle after
reset. The count of words since the last marked word is set to 1,024, because
the words received while the gains wind up after reset carry the mark. Words on the inputs during reset are ignored, and words and gradients in
the pipeline are lost. A word in the first cycle after reset is the first word
of the stream and leaves when the next word arrives. The phasor, the stored
errors and points and the other data registers are not reset.

Resources
---------

Per clock the unit uses 512 filter multiplies (16 x 16 bits), 512 gradient
multiplies (12 x 16 bits), 32 CMA multiplies, 64 for the two rotations of the
DD error and 6 for the unique-word check, plus the 8 slicers and one 256-entry
phasor table. The gradient reads the 30 points of each word 16 words after the
filter, so they wait in a 16-stage shift register of 960 bits that moves with
the filtered words. The errors wait in a store of 16 entries of 193 bits
(8 complex errors and the DD bit), written in cycle T + 16 at the index of the
word modulo 16 and read into a register when word ``n + 15`` is filtered, one
word before the products are formed.

Hierarchy
---------

Nearly all of the multiplies sit in two kinds of identical parts, which are
synthesized alone and can be placed as blocks. Every output of a part is
registered. Each part registers its own saturation flags, and its parent
counts the registered flags, so ``o_evt`` keeps the timing given above.

.. list-table::
   :header-rows: 1

   * - instance
     - module
     - count
     - contents
   * - ``u_filter``
     - ``rdm_eq_filter``
     - 1
     - valid chain, count of the saturated output rails
   * - ``u_filter.g_sym[s].u_sym``
     - ``rdm_eq_filter_sym``
     - 8
     - output symbol ``s``: 64 products of 16 by 16 bits, complex sums,
       four adder levels, rounding
   * - ``u_update``
     - ``rdm_eq_update``
     - 1
     - points of the last 16 filtered words, error store, step size of the
       word, count of saturated rails, readback select
   * - ``u_update.g_tap[k].u_tap``
     - ``rdm_eq_update_tap``
     - 16
     - tap ``k``: 32 products of 12 by 16 bits, sums over the 8 symbols
       of the word, step and saturation of the accumulator, rounded readback
   * - ``u_error``, ``u_uw``
     - ``rdm_eq_error``, ``rdm_eq_uw``
     - 1 each
     - as in the file table above
   * - ``u_ctrl``, ``u_phasor``
     - ``rdm_eq_ctrl``, ``rdm_eq_phasor``
     - 1 each
     - synthesized with the own logic of ``rdm_eq``

The part of tap ``k`` takes the points ``p[16 n + 2 s + 8 - k]`` of its
symbols and its start value (``A_8.re = 2^30``, 0 for every other tap) as
ports, so all 16 instances are the same module.

Verification
------------

The unit testbench (``dv/unit/eq``) sends frames of the frame format (unique
word 32, header 96, 480 data symbols) as T/2 words through a channel built in
double precision: a raised-cosine pulse (roll-off 0.2), a carrier phase equal
to the tracking phase on ``i_track_phase``, and Gaussian noise. The channels
are a two-path echo (second path 0.3 at 1.25 symbols, 0.8 rad) and a group
delay spread over six paths from -1 to +1.5 symbols. 32APSK uses the ring
ratios 2.84 and 5.27 and the constellation points of the demapper, and
``cma_radius`` is E|s|^4 / E|s|^2 of the data symbols. Words arrive with
random gaps at the stated rate.

A transaction model written from this chapter runs beside the unit, clock by
clock, and every output word, tag, beat, status field and event count must
match it exactly. The testbench also checks the output order against the
words sent and measures the MER of the data symbols of the last words against
the symbols sent, after removing the tracking phase. In ``EQ_AUTO`` runs it
plays the demapper's MER estimator with windows of 256 data symbols. It has no
tracking loop, so its estimate does not remove a rotation that CMA leaves on
the constellation. The QPSK ``EQ_AUTO`` runs therefore use ``mer_shift`` 4,
which switches before CMA has turned the constellation, and the reset value
``mer_shift`` 6 is run on 32APSK only.

.. list-table::
   :header-rows: 1

   * - run
     - case
     - checks beyond the model
   * - ``cma_dd_qpsk_echo``, ``cma_dd_qpsk_gd``
     - QPSK, 25 dB, CMA then DD by register after 1,000 words
     - MER at least 22 dB, DD state, no unique-word restart
   * - ``auto_qpsk_gd``
     - QPSK, 25 dB, ``EQ_AUTO`` with ``mer_shift`` 4
     - as above, and no restart at all
   * - ``cma_dd_apsk_echo``, ``cma_dd_apsk_gd``, ``auto_apsk_echo``
     - 32APSK, 35 dB, tracking phase 25, -40 and 20 degrees, ``EQ_AUTO``
       with ``mer_shift`` 3
     - MER at least 32 dB, DD state, no unique-word restart (no restart at
       all in ``EQ_AUTO``)
   * - ``apsk_phase_ramp``
     - 32APSK, 35 dB, carrier phase turning by 2e-5 of a turn per symbol,
       followed by ``i_track_phase`` two words behind the words sent
     - MER at least 32 dB
   * - ``mixed_banks_pilots``
     - frames alternate between bank 0 (32APSK, unique word 32) and bank 1
       (QPSK, unique word 48), pilot blocks every 96 data symbols, 80% word
       rate, ``EQ_AUTO``
     - MER at least 32 dB at 35 dB
   * - ``noiseless_apsk_echo``
     - 32APSK without noise, echo channel
     - MER at least 38 dB
   * - ``auto_apsk_reset_values``
     - 32APSK, 35 dB, echo, ``EQ_AUTO`` with the reset values of ``EQ_CTRL``,
       6,000 words
     - MER at least 32 dB, DD state, no unique-word restart
   * - ``auto_apsk_data16``
     - as ``auto_apsk_reset_values`` without noise, with 16 data symbols a
       frame (``+data_len``)
     - as above (7.17 dB and no DD switch with the data radius on every field)
   * - ``dlms_sparse``
     - QPSK, 25 dB, echo, CMA then DD after 1,000 words, 25% word rate
     - MER at least 22 dB
   * - ``ctrl_modes``
     - mode changes among all four modes and freeze toggles under traffic,
       a new tap selection in every cycle, 70% word rate
     - model only
   * - ``reset_mid``
     - three resets in mid-adaptation, words during reset and in the first
       cycle after it
     - model only
   * - ``lock_restart``
     - falling timing lock, falling frame lock (each with the word 12 words
       later marked), a dropout, two ``restart`` edges, every third frame ends
       with an ``aborted`` symbol
     - at least 4 restarts
   * - ``dropout_hold``
     - two dropouts that end frame lock, with the first word after the cut
       marked 70 words later, frame lock back before the mark on the second
     - no restart before the word after a marked word, one restart at each
   * - ``uw_slip``, ``uw_slip_early``
     - one symbol inserted into (removed from) the channel after DD
       convergence, so the output is one symbol late (early) against its tags
     - a unique-word restart within 2,500 words of the slip
   * - ``uw_slip_cma``
     - as ``uw_slip`` with ``mer_shift`` 20, so the unit is still in CMA at
       the slip
     - as ``uw_slip``
   * - ``fade_r2``
     - 200 words of noise at full level with valid and both locks high
       after DD convergence, then the signal again
     - MER at least 22 dB over the last 600 words, DD state
   * - ``saturate``
     - input 6 times too large, step shift 2
     - accumulator saturations counted
   * - ``level_block``
     - as ``auto_apsk_reset_values``, with ``i_level_steady`` low and the
       words marked while the input is 4 times too large from reset, decaying
       to the nominal level over 800 words, and again 4 times too large for
       200 words from word 3,000, with the marks from 10 words before to 10
       words after
     - no write and no tap change while ``i_level_steady`` is low or within
       1,024 words after a marked word, DD state only after the level
       settled, no restart, MER at least 32 dB
   * - ``level_slow``
     - as ``level_block`` at an 18% word rate, with ``i_level_steady`` 150
       words ahead of the marks (``+level_lead``), as the flags lead the
       marked words in the chain
     - as ``level_block``
   * - ``cma_stuck``
     - QPSK, 25 dB, echo, ``EQ_AUTO`` with ``mer_shift`` 20, so the DD switch
       is never made, 17,000 words
     - first restart one window after 16,384 adapted words (within 100
       words), no DD state
   * - ``cma_stuck_level``
     - as ``cma_stuck`` on the group delay at 90% word rate, with
       ``i_level_steady`` and the level mark each turning on and off at
       random, 40,000 words
     - a restart, none before 16,384 adapted words, no write while the level
       is unsettled
   * - ``ctrl_level``
     - as ``ctrl_modes`` with ``i_level_steady`` and the level mark each
       turning on and off at random
     - no write while the level is unsettled

The same cases run longer, at other word rates and with other seeds in
``runs_long`` (``make test-long``, 12 runs, all passing, MER 21.1 dB for QPSK
at 20 dB and 35.3 to 36.1 dB for 32APSK at 35 dB). The MER is measured over
the last 600 words (800 for ``mixed_banks_pilots``, 1,000 for
``apsk_phase_ramp``, 1,500 for ``noiseless_apsk_echo``). The results of
``dv/scripts/run_unit.sh dv/unit/eq`` (26 runs, all passing, with the unit
radius on the known fields) were:

.. list-table::
   :header-rows: 1

   * - run
     - MER (dB)
     - restarts (unique word)
   * - ``cma_dd_qpsk_echo``
     - 24.7
     - 0 (0)
   * - ``cma_dd_qpsk_gd``
     - 24.9
     - 0 (0)
   * - ``auto_qpsk_gd``
     - 24.7
     - 0 (0)
   * - ``cma_dd_apsk_echo``
     - 35.2
     - 0 (0)
   * - ``cma_dd_apsk_gd``
     - 36.0
     - 0 (0)
   * - ``auto_apsk_echo``
     - 35.3
     - 0 (0)
   * - ``auto_apsk_reset_values``
     - 34.3
     - 0 (0)
   * - ``auto_apsk_data16``
     - 36.0
     - 0 (0)
   * - ``apsk_phase_ramp``
     - 35.4
     - 0 (0)
   * - ``mixed_banks_pilots``
     - 35.3
     - 0 (0)
   * - ``noiseless_apsk_echo``
     - 44.6
     - 0 (0)
   * - ``dlms_sparse``
     - 24.5
     - 0 (0)
   * - ``fade_r2``
     - 24.5
     - 2 (2)
   * - ``lock_restart``
     - 24.3
     - 4 (0)
   * - ``dropout_hold``
     - 24.6
     - 2 (0)
   * - ``uw_slip``
     - not aligned by design
     - 14 (14)
   * - ``uw_slip_early``
     - not aligned by design
     - 17 (17)
   * - ``uw_slip_cma``
     - not aligned by design
     - 8 (8)
   * - ``level_block``
     - 32.3
     - 0 (0)
   * - ``level_slow``
     - 32.3
     - 0 (0)
   * - ``cma_stuck``
     - 18.9, CMA only
     - 1 (0), at word 16,429
   * - ``cma_stuck_level``
     - 17.0, CMA only
     - 1 (0), at word 25,436

Every run matched the model exactly. In the chain (``dv/top/gateway``, runs
``eq_.*`` with the reset values of ``EQ_CTRL`` and ``CARRIER_CTRL``), the
equalizer boundary matched its model in every run, ``eq_mer`` measured
40.80 dB, ``eq_gd_qpsk`` and ``eq_echo_32apsk`` gave the figures at the top of
this chapter, and ``eq_modes`` and ``eq_reset`` passed. With ``amp_enable`` 1,
``eq_echo_32apsk`` ends at 27.6 dB, below its bound of 30 dB (Register
settings).

The top-level testbench runs the model of the unit on the unit's own port
values, ``i_level_mark`` included, so the level rule is checked at the
equalizer boundary in every run.

Not covered: 8PSK and 16APSK data in the unit testbench, and a tracking phase
that moves faster than about 2e-5 of a turn per symbol. The phase that the DD
error uses is read one clock before the word enters the tracking section, so it
lacks only the corrections that the tracking loop makes in that clock and in
its own update delay.
