Carrier tracking section
========================

The tracking section (``rdm_carrier_track``) removes the residual carrier
phase that the feedforward section leaves. A decision-directed PLL runs on the
data symbols at one update per word, and at every unique word the phase
measured on the known unique-word symbols replaces the loop's phase. A
replacement larger than a programmed limit is a cycle slip. The frame in which
the slip happened is closed with the ``aborted`` tag on its last data symbol,
so the output buffer drops it or completes it with the abort flag. The words
wait in a delay line of 32 words, so that this frame's last word is still
inside when the next unique word has been measured, and they are derotated on
the way out with the phase of their own frame.

The section sits after the equalizer in the gateway and after the feedforward
section in the telemetry build. It takes at most one word per clock and never
stalls. ``rdm_carrier`` instantiates it.

=============================  =================================================
File                           Content
=============================  =================================================
``rdm_carrier_track``          loop, unique-word decision, delay line, output
``rdm_carrier_track_rot``      derotation of one word, two phases per word
``rdm_carrier_track_uw``       unique-word correlation
``rdm_carrier_track_atan``     vectoring CORDIC
``rdm_carrier_track_pkg``      widths, phasor table, tables of 1/n and atan
``rdm_slicer``                 hard decisions, described in the demapper chapter
=============================  =================================================

Ports
-----

=================  =========  ===================================================
Port               Direction  Use
=================  =========  ===================================================
``i_cfg``          in         ``track_cfg_t``, see below
``i_frame_cfg``    in         two banks: unique word, its length, modulation
``i_demap_cfg``    in         ring ratios ``ring1`` and ``ring2`` for the slicer
``i_dropout``      in         ``dropout_t`` from the dropout detector
``i_valid``        in         word valid
``i_syms``         in         8 symbols, symbol 0 oldest, unit amplitude 4,096
``i_tags``         in         per-symbol tags
``i_beats``        in         beat count, passed through
``o_valid``        out        word valid
``o_syms``         out        derotated symbols
``o_tags``         out        tags, with ``aborted`` set on a slipped frame's ``eof``
``o_beats``        out        beat count of the word
``o_phase``        out        loop phase, signed 16-bit, 2^16 is one turn
``o_stat``         out        ``track_stat_t``
``o_evt``          out        ``track_evt_t``, one-clock pulses
=================  =========  ===================================================

The parameter ``HAS_APSK`` (default 1) is passed to the slicers. With 0, banks
that hold 16APSK or 32APSK are sliced as QPSK.

Configuration
-------------

=================  ===========================================================
Field              Use
=================  ===========================================================
``enable``         0 holds the phase and frequency at 0, so words pass with
                   only the rounding of the rotation, and no slip is counted
``hold``           1 freezes the phase and the frequency and skips the
                   unique-word replacement
``kp_shift``       proportional gain, 2^-kp_shift
``ki_shift``       integral gain, 2^-ki_shift
``slip_limit``     largest unique-word difference that is not a slip, in units
                   of 2^-16 turn
=================  ===========================================================

The loop also holds, exactly as with ``hold``, while ``i_dropout.active`` is
high. With ``kp_shift`` 0 and ``ki_shift`` 7 the loop has a damping of 0.89 and
a noise bandwidth B_L T of 1.0e-3 per symbol, for words that carry 8 data
symbols of unit mean energy (Kp = 2 pi 2^-8 and Ki = 2 pi 2^-15 radian per
radian and word). This figure is computed from the loop equations below and
was not measured.

Loop
----

The loop keeps the phase ``theta`` (unsigned 32-bit, 2^32 is one turn, wraps)
and the frequency ``f`` (signed 24-bit, in the same units per word). The angle
of a word is ``a = theta >> 16``, sampled in the clock in which the word
enters.

Derotation
~~~~~~~~~~

A symbol ``y`` is turned by ``-a``. The angle is rounded to 1/1,024 turn,
``c = ((a + 32) mod 2^16) >> 6``, and with ``q = c >> 8`` and ``m = c mod 256``
the table gives ``C = round(2^14 cos(2 pi m / 1024))`` and
``S = round(2^14 sin(2 pi m / 1024))``. The phasor ``(cs, sn)`` is ``(C, S)``,
``(-S, C)``, ``(-C, -S)`` or ``(S, -C)`` for ``q`` = 0 to 3. Then

* ``re' = sat(floor((re cs + im sn + 2^13) / 2^14))``,
* ``im' = sat(floor((im cs - re sn + 2^13) / 2^14))``,

where ``sat`` limits to -32,768 to 32,767. A limited value raises
``o_evt.int_sat``.

Phase detector
~~~~~~~~~~~~~~

Only symbols tagged ``FLD_DATA`` or ``FLD_DROP`` steer the loop. Each gets the
hard decision ``d`` of the slicer (demapper chapter, Hard decisions) for the
modulation of its bank and the ring ratios of ``i_demap_cfg``, and
``p = im' dr - re' di``. The known fields are left out because an 8PSK loop
that has slipped by 45 degrees would be pulled from both sides of a QPSK
decision boundary on them, and the unique word sets the phase anyway. With
``n`` the number of such symbols in the word (0 to 8) and ``P`` the sum of
their ``p``,

``e = floor(P INV[n] / 2^16)``, with ``INV[n] = round(2^16 / n)``
(0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192 for ``n`` = 0 to 8).

``e`` is about 2^24 sin(phi) for a phase error phi and unit mean energy.

Update
~~~~~~

Every valid word updates the loop once, 11 clocks after it entered, unless the
loop is frozen (``hold``, dropout), disabled, or not yet anchored (below).

* With ``n`` > 0: ``f' = limit(f + floor(e / 2^ki_shift))`` and
  ``theta' = theta + f' + floor(e / 2^kp_shift)`` modulo 2^32. ``limit`` keeps
  ``f`` within plus or minus (2^23 - 1) and raises ``o_evt.int_sat`` when it
  acts.
* With ``n`` = 0: ``f' = f`` and ``theta' = theta + f``.

A word therefore sees the corrections of the words that entered at least 11
clocks before it.

Unique word
-----------

Symbol index ``k`` counts from 0 at the symbol tagged ``sof``. Each symbol
tagged ``FLD_UW`` with ``k`` below ``uw_len`` of its bank is a known symbol
``s_k = (1 - 2 uw[k]) exp(j pi/4) j^(k mod 2)`` (frame format chapter). The
derotated symbol is multiplied by the conjugate of ``(1 - 2 uw[k]) j^(k mod 2)``,
that is ``(1 - 2 uw[k]) (re', im')`` for even ``k`` and
``(1 - 2 uw[k]) (im', -re')`` for odd ``k``, and the products are summed over
the unique word into ``Z`` (24-bit, exact). The unique word ends at the symbol
with ``k = uw_len - 1``.

The angle of ``Z`` comes from a vectoring CORDIC with 18-bit angles in units of
2^-18 turn. When ``Z.re`` is negative, ``(x, y) = -Z`` and ``z = 2^17``,
otherwise ``(x, y) = Z`` and ``z = 0``, with ``x`` and ``y`` 27-bit signed.
For ``i`` = 0 to 13, when ``y >= 0`` the step is ``x += y >>> i``,
``y -= x >>> i`` (both from the values before the step) and ``z += atan_i``,
and otherwise ``x -= y >>> i``, ``y += x >>> i`` and ``z -= atan_i``, with
``atan_i = round(atan(2^-i) 2^18 / (2 pi))`` = 32768, 19344, 10221, 5188, 2604,
1303, 652, 326, 163, 81, 41, 20, 10, 5. ``z`` wraps modulo 2^18. The angle is
``A = ((z + 2) mod 2^18) >> 2``.

The difference is ``D = (A - 8192 - (J - J_uw)) mod 2^16`` as a signed 16-bit
number. ``J`` is the sum modulo 2^16 of every ``D`` applied so far and ``J_uw``
its value when the last word holding a unique-word symbol entered. The term
removes a correction that took effect after this unique word had passed the
loop, which happens only with frames of fewer than about 16 words.

``D`` is decided 16 clocks after the word that holds the last unique-word
symbol entered. ``o_stat.uw_error`` takes ``D`` then. Unless the loop is
frozen or disabled, ``D`` is applied: ``theta`` gains ``D 2^16`` in the next
clock (together with any word update of that clock), and the words of the
same frame that are already past the loop get ``D`` on the way out (Output).
The first decision after reset, after ``enable`` was low or after a dropout
start anchors the loop. It is applied but never counts as a slip, and the
decision-directed updates wait for it.

Cycle slip
~~~~~~~~~~

An applied ``D`` with ``|D|`` above ``slip_limit`` on an anchored loop is a
cycle slip, whatever its angle. ``o_evt.slip`` pulses in the clock after the
decision. The frame to abort is the one whose ``eof`` lies in the unique word's own word
before the ``sof`` or in the valid word just before it. Its ``eof`` symbol leaves with ``aborted`` set, and ``o_evt.slip_abort``
pulses with that word's ``o_valid``. No frame is aborted when the unique word does not directly follow an ``eof``
(the first frame after reset, a search or a cut), because the frame before
it has then left the line. Frames that were dropped by the synchronizer (``FLD_DROP``)
can carry the flag too, which changes nothing downstream.

A step of the channel phase between two references of the feedforward section
is absorbed by the second reference, so it reaches this section only as the
error of the symbols between them and not at the next unique word. Such a step
is found and counted by the feedforward section (carrier recovery chapter,
Cycle slips), which closes the damaged frame with the ``aborted`` tag before
the words arrive here. This section passes that tag on unchanged. The check
above finds the slips of this loop itself, for example a walk of the
decision-directed loop to a neighbouring point of the constellation. Both
kinds count in ``o_track_evt.slip`` of ``rdm_carrier``, while ``o_evt.slip``
of this section reports its own only.

Delay line and output
---------------------

Words enter the line 3 clocks after ``i_valid`` and leave it when the 32nd
later word enters, so the line never drains by itself. The upstream flush
after a dropout pushes the words out. A word leaves on ``o_valid`` 3 clocks
later. The words of a frame therefore leave only after its next unique word
has been decided, because the decision comes at most 16 clocks and the
unique word at most 8 words after the frame's last word.

Each word that enters with a ``sof`` symbol opens a new frame epoch (2 bits,
wrapping). The unique-word corrections of each epoch are summed as ``C_e``
(modulo 2^16). A word records its angle ``a``, its epoch ``e`` and ``C_e`` on
entry, and a word with a ``sof`` also records ``C_(e-1)``. On the way out the
symbols from the ``sof`` on (or the whole word) are derotated by
``a + (C_e now - C_e at entry)`` and the symbols before the ``sof`` by
``a + (C_(e-1) now - C_(e-1) at entry)``, with the rounding and saturation of
the derotation above. A correction therefore reaches every word of its own
frame, including the unique word and header, and no word of the frame before.
Words of at most four frames are inside at any time, because a frame is at
least 113 symbols.

Latency and reset
-----------------

=============================================  ==================================
From (cycle t)                                 To
=============================================  ==================================
word with ``i_valid``                          its loop update, cycle t + 11
word with ``i_valid``                          enters the line, cycle t + 3
32nd later word with ``i_valid`` (cycle u)     the word on ``o_valid``, cycle u + 6
word holding the last unique-word symbol       ``D`` in ``o_stat.uw_error``,
                                               ``o_evt.slip``, cycle t + 16
word holding the last unique-word symbol       ``theta`` with ``D``, cycle t + 17
``theta``                                      ``o_phase`` and ``o_stat.phase``,
                                               same cycle
word with ``i_valid``, a limited rotation      ``o_evt.int_sat``, cycle t + 5
word with ``i_valid``, a limited ``f``         ``o_evt.int_sat``, cycle t + 11
word on ``o_valid`` (cycle u), limited output  ``o_evt.int_sat``, cycle u + 2
=============================================  ==================================

``o_evt.int_sat`` is high for one cycle however many of these fall on it.

``o_stat.phase`` and ``o_phase`` are ``theta >> 16``, ``o_stat.freq`` is
``f >> 8``.

The reset is synchronous and active low. It clears the phase, the frequency,
the corrections, the epoch, the anchor, a pending abort, the events,
``o_stat.uw_error`` and the valid bits of the pipeline and the line. Words
inside are lost. A word in the first cycle after reset is taken normally. A
unique word that was being summed at reset is lost, and the position count
restarts at the next ``sof``.

Verification
------------

``dv/unit/track`` drives frames of every modulation through the section with a
phase offset, a frequency offset, noise and sparse words. The phase error of every unique word is checked bit-exactly in
``o_stat.uw_error`` against a model of the arithmetic above, with frames
starting in every lane and unique words of odd and even length. It checks tags and
beats word for word, the MER of each frame's data against the transmitted
points, the slip count, the cycle of each slip event and which frame is
aborted. Further cases cover the unique-word replacement alone (no
decision-directed gain), a small slip limit, frames of 9 data symbols, reset,
dropout, ``enable`` low and ``hold`` for one frame. ``reset_uw_end`` resets
the section at each of six clock offsets after the last word of a unique word
and checks that the unique-word sum in flight gives no decision after the
reset. A second instance with
``HAS_APSK`` 0 must match the first exactly in the QPSK and 8PSK cases. It also checks a
stand-alone ``rdm_slicer`` on random symbols, modulations and ring ratios
against the slicer rules at exactly ``SLICER_LAT`` clocks. The unit's
``runs`` file lists the cases (``make test``). A run that has not ended after
``+max_cycles`` clocks (100,000 unless given, about 20 times the longest run) stops
with a watchdog error.
The loop bandwidth was not measured.
