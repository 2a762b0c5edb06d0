Commit sequencer (rdm_commit)
=============================

The commit sequencer decides when each group of shadow registers becomes
active. In frame lock a commit takes effect at one frame start for the whole
chain: ``rdm_ictl`` switches its step exactly at the first strobe of that
frame, the units upstream of it switch when the vector that holds that strobe
enters them, and the units after the synchronizer switch by the bank bit that
the synchronizer latches for the frame. Out of lock, and whenever a frame
start cannot be honoured, every group applies at once. ``rdm_regs`` copies a
group of shadow registers to its active registers on the group's strobe of
``o_apply``.

Two helpers in ``rdm_top`` complete the sequencer. ``rdm_cfg_bank`` tells it
when the inactive frame bank is no longer read anywhere in the chain, and one
``rdm_cfg_hold`` per reader delays the settings of the ``other`` group that are
read after the synchronizer until the target frame reaches that reader.

Groups
------

============  ==================================================  ==============================
Group         Registers                                           Applied in lock
============  ==================================================  ==============================
``front``     ``front_cfg``                                       upstream rule below
``decim``     ``decim_cfg``                                       with ``front``
``derot``     ``derot_cfg``                                       upstream rule below
``mfilt``     ``mfilt_cfg``                                       upstream rule below
``ted``       ``ted_cfg`` and the ``ictl_cfg`` step               with ``i_switch_done``
``bank``      ``frame_cfg`` into the inactive bank, bank flip     before the target frame is
                                                                  armed (bank rule below)
``other``     everything else                                     when the target frame start
                                                                  leaves the synchronizer, and
                                                                  at each reader after it by
                                                                  the hold rule below
============  ==================================================  ==============================

Ports
-----

=======================  =========  ============================================
Port                     Direction  Use
=======================  =========  ============================================
``i_req``                in         commit request, one-clock pulse from
                                    ``rdm_regs``
``i_sync_lock``          in         ``sync_stat.lock``
``i_dropout``            in         from ``rdm_dropout``
``i_step``               in         shadow step H (u2.32)
``i_step_active``        in         active step H (u2.32)
``i_decim``              in         shadow ``decim_cfg_t``
``i_decim_active``       in         active ``decim_cfg_t``
``i_bank``               in         current bank (``rdm_regs`` ``o_bank``)
``i_spare_free``         in         no word of the inactive bank is left in
                                    the chain (``rdm_cfg_bank``)
``i_next_sym_valid``     in         ``rdm_demap_sync`` ``o_next_valid``
``i_next_sym``           in         ``rdm_demap_sync`` ``o_next_sym``
``i_frame_len``          in         ``rdm_demap_sync`` ``o_frame_len``
``i_arm``                in         ``rdm_demap_sync`` ``o_arm``
``i_arm_sym``            in         ``rdm_demap_sync`` ``o_arm_sym``
``i_out_valid``          in         ``rdm_demap_sync`` ``o_valid``
``i_out_sym``            in         ``rdm_demap_sync`` ``o_out_sym``
``i_out_flush``          in         ``rdm_demap_sync`` ``o_flush``
``i_place_valid``        in         ``rdm_ictl`` ``o_place_valid``
``i_strobe_cnt``         in         ``rdm_ictl`` ``o_strobe_cnt``
``i_count``              in         ``rdm_ictl`` ``o_count``
``i_parity``             in         ``rdm_ictl`` ``o_parity``
``i_switch_done``        in         ``rdm_ictl`` ``o_switch_done``
``o_apply``              out        ``commit_apply_t``, one-clock strobes
``o_apply_now``          out        the strobes of ``o_apply`` in the same
                                    clock apply at once (immediate commit,
                                    loss of lock or dropout)
``o_ictl_switch``        out        to ``rdm_ictl`` ``i_switch`` (level, one
                                    clock ahead of the request)
``o_switch_step``        out        to ``rdm_ictl`` ``i_switch_step`` and
                                    ``rdm_regs`` ``i_commit_step``
``o_switch_strobe``      out        to ``rdm_ictl`` ``i_switch_strobe``
``o_decim_flush``        out        to ``rdm_decim`` ``i_flush`` (pulse)
``o_rescale``            out        to ``rdm_derot`` and ``rdm_carrier``
                                    ``i_rescale`` (pulse)
``o_rescale_shift``      out        new minus old decimation stages, signed
``o_ted_hold``           out        to ``rdm_ted`` ``i_hold`` (level)
``o_sync_cut``           out        to ``rdm_demap_sync`` ``i_cut`` (pulse)
``o_arm_hold``           out        to ``rdm_demap_sync`` ``i_arm_hold``
``o_stat``               out        ``commit_stat_t``
=======================  =========  ============================================

Parameters ``FRONT_LAT`` (6), ``DECIM_BASE_LAT`` (1), ``DECIM_STAGE_LAT``
(6), ``DEROT_LAT`` (11) and ``MFILT_LAT`` (10) are the fixed latencies in
clocks of ``rdm_front``, ``rdm_decim`` (1 + 6k for k stages), ``rdm_derot``
and ``rdm_mfilt`` from their ``i_valid`` to their ``o_valid``.
``HOLD_VECTORS`` (64) is the timing-integrator hold after a decimation change.

Symbols and strobes
-------------------

``rdm_ictl`` numbers its instants (strobes) from 0 after reset, and instant
0 is on-time. ``rdm_compact`` pairs each on-time instant with the mid-symbol
instant after it, and ``rdm_demap_sync`` numbers the symbols of its input words
from 0 after reset (``o_next_sym``, ``o_arm_sym`` and ``o_out_sym`` are such
numbers, 32 bits, modulo 2^32). The compactor flags its padding and zero words,
which have no strobes, and the synchronizer leaves flagged symbols out of its
symbol numbers, so every on-time instant is one symbol. While the placed
instants alternate, the on-time instant of symbol s is therefore strobe 2s.

A dropout can break the alternation. An on-time point left without its
mid-symbol point at the dropout still becomes a symbol, a mid-symbol point that
leads the first vector after it has no partner and becomes none, and
``rdm_ictl`` moves the parity on across the gap without counting the instants
that it coasts. The unit therefore keeps the kind of the instant that follows
the last placement with instants, and a skew K (32 bits, modulo 2^32, 0 after
reset). A placement with instants whose first instant is mid-symbol
(``i_parity`` = 1) where an on-time instant was due adds 1 to K, and one whose
first instant is on-time where a mid-symbol instant was due subtracts 1. The
on-time strobe of symbol s is 2s + K. A break can only come with a dropout,
which ends a commit in flight, so K is constant while a target is placed.

Request and status
------------------

``i_req`` sets ``pending``. A request is started in the first clock in which
no commit is in flight, ``i_spare_free`` is high and neither that clock nor
the one before it carries a ``bank`` strobe. The bank flips at the end of the
strobe clock and ``rdm_cfg_bank`` sees the flip one clock later, so
``i_spare_free`` is not used in those two clocks. While one commit is in
flight a further request stays pending and starts after it, and requests that
arrive while one is pending merge with it. Every commit writes the inactive
bank, so the start rule is what keeps a bank from being written while frames
that read it are still in the chain. ``o_stat`` is registered:

===============  ================================================================
Field            Meaning
===============  ================================================================
``pending``      a request has not started yet
``in_flight``    a started commit has groups left to apply, the frames before
                 its target have not all reached the demapper, or the decimation
                 hold is running
``done``         the last started commit has finished and no request came since
===============  ================================================================

A commit starts in clock t (``i_req`` in clock t, or the end of the previous
commit) and is immediate when, in clock t, ``i_sync_lock`` is low or
``i_decim.stages`` differs from ``i_decim_active.stages``. In clock t + 1
``o_switch_step`` takes ``i_step`` of clock t and holds it until the next
commit starts. ``rdm_regs`` loads the active step from ``o_switch_step`` with
the ``ted`` group, while the other ``ted`` registers come from the shadow set
at the strobe edge. A step written after clock t therefore waits for the next
commit, in lock and out of lock alike.

Immediate commit
----------------

Every strobe of ``o_apply`` is high in clock t + 1. When the decimation
changes, ``o_sync_cut`` is also high in clock t + 1, so the frame in progress
is closed as aborted and the synchronizer searches again. An immediate commit
without a change of decimation is made only out of lock and never cuts. A commit without a change of decimation then
has ``done`` low in clock t + 1 and set in clock t + 2, so ``done`` falls and
rises again even when the request came while ``done`` was set, and every
commit raises the commit-done interrupt.

A change of decimation also pulses ``o_decim_flush`` and ``o_rescale`` in
clock t + 1, with ``o_rescale_shift`` equal to the new stages minus the old
ones (the derotator frequency and ramp scale by 2^shift). ``o_ted_hold`` is
then high from clock t + 1 until ``HOLD_VECTORS`` placements of ``rdm_ictl``
have been counted, and ``done`` is set in the clock after that. The frames
that the transient crosses are dropped by the synchronizer: the open frame is
closed with ``aborted``, frames already placed after the cut are removed, and
the synchronizer relocks by search, so no partial frame is passed on. Each
frame closed this way counts in ``obuf_evt.frame_abort`` if it was admitted,
and is otherwise never admitted.

Commit in lock
--------------

Target. With F = ``i_frame_len`` and P0 = ``i_next_sym`` in clock t, the
target is the least symbol number P = P0 + j F, j >= 0, with

- 2P + K - (``i_strobe_cnt`` + ``i_count`` in clock t) >= LEAD, where
  LEAD = (FRONT_LAT + DECIM_BASE_LAT + 5 DECIM_STAGE_LAT + DEROT_LAT +
  MFILT_LAT + 5) * LANES strobes (1008 in the gateway build, 252 in the
  telemetry build),
- P not armed by the synchronizer (P is at or after ``i_next_sym``, and no
  ``i_arm`` for P in the clock of the decision).

The search takes one step of F per clock, starting from P0, and restarts from
``i_next_sym`` if the chain arms the candidate meanwhile. The lead covers the
latency of every unit from ``rdm_front`` to ``rdm_ictl`` at the largest
decimation, at one vector per clock and at least one strobe per sample, and
the arm rule covers the synchronizer, which fixes the bank of a frame when it
arms it, one or more frames ahead. A request made less than the lead before a
frame start therefore takes effect at a later frame start, never partly.

Step. In the clock after the target is found, the switch request rises with
``o_switch_strobe`` = 2P + K, and stays high until ``i_switch_done``.
``o_switch_step`` is the step latched when the commit started. The request is
held in a register, and ``o_ictl_switch`` carries its next value, one clock
ahead, which ``rdm_ictl`` registers. The controller therefore sees the request
in the clock in which ``o_switch_strobe`` is new, and its placement logic
starts from a register instead of a port. ``o_ictl_switch`` is combinational
from the target search, ``i_sync_lock``, ``i_dropout`` and ``i_switch_done``.
``rdm_ictl``
places instant 2P + K with the old step and every later step with the new one
(see its chapter). The ``ted`` group applies in the clock after
``i_switch_done`` and ``rdm_regs`` loads ``o_switch_step``, so the active step
equals the switched step even when ``ICTL_STEP_LO`` or ``ICTL_STEP_HI`` was
written after the request, and no instant is lost or repeated.

Upstream. In every clock c the unit registers r = 2P + K - (``i_strobe_cnt`` +
``i_count``), limited to 0 to 2^20 - 1, and in clock c + 1 it registers the
samples left, S = floor(r * ``i_step_active`` / 2^32), which the thresholds
compare in clock c + 2. A group that passes its threshold in clock c + 2 is
strobed in clock c + 3, and ``rdm_regs`` loads its active set at the end of
that clock, so a placement reaches the units 4 clocks (APPLY_LAT) after it is
on the ports. The matched filter and the first stage of the front end read
their settings one clock after their vector, and the derotator reads them in
the clock of its vector, so its threshold counts one clock more. With k the
active stages, a group applies when

- ``mfilt``: S <= ceil((MFILT_LAT + 4) / 2^k) * LANES,
- ``derot``: S <= ceil((MFILT_LAT + DEROT_LAT + 5) / 2^k) * LANES,
- ``front`` and ``decim``: S <= floor((MFILT_LAT + DEROT_LAT + FRONT_LAT +
  DECIM_BASE_LAT + 4 + k DECIM_STAGE_LAT) * LANES / 2^k),

and every upstream group left applies with ``i_switch_done``. The thresholds
act from the second clock of the flight on, because S in the first one can
still belong to a candidate that the search replaced. The samples left are
predicted with the step without the loop correction. The derotator and
matched-filter thresholds are rounded up to whole vectors of 2^k clocks, so
with evenly spaced vectors these units take the new set from the vector that
holds the target strobe or from the one after it. LEAD stays
above the front-end threshold with the flight's first clocks added, so no
group passes its threshold at the start of a flight.

Bank. While the bank group is left and ``i_next_sym`` equals P, the unit
holds ``o_arm_hold`` high, so the synchronizer arms no frame. In the first
such clock without ``i_arm`` it applies ``bank``, and it keeps the hold until
``i_bank`` differs from its value when the commit started. The frame before
the target is then armed with the old bank and the target with the new one.
``rdm_regs`` must flip ``o_bank`` within 8 clocks of the strobe, which an
assertion checks. If a timing slip moves the chain past P before that, the
bank group applies at once and the new bank starts at the frame after the
slip, which the slip rule drops.

Completion. ``other`` applies in the first clock in which it is the only group
left, ``i_out_valid`` is high and ``i_out_sym`` + n > P (as a signed 32-bit
difference), where n is the number of zero bits of ``i_out_flush``, that is
when the word holding the target start leaves the synchronizer. Flush symbols
are never counted, so a partial or zero word of a flush never completes a
commit for a later start. The commit then stays in flight until
``i_spare_free`` is high, which is when the last word of the frames before the
target has entered the demapper, and ``done`` is set in the clock after that.
A loss of lock or a dropout at this point does not end the commit, because
the words already tagged still pass or are flushed to the demapper. The
drain takes about 1,650 symbols after the target start leaves the
synchronizer (250 clocks at 2.4 Gbaud, 15,500 at 37.5 Mbaud and 60,000 at
9.375 Mbaud). A request that arrives while a commit is in flight therefore
starts at the earliest when the previous target has reached the demapper, so
its own target lies at least about 2,450 symbols (the synchronizer and the
units up to the demapper) after the previous one.

Loss of lock or a dropout (``i_dropout.active``) while a commit is being
placed applies every group that is left at once, with ``o_apply_now`` high,
and ends the commit.
The switch request falls at the edge that raises those strobes
(``o_ictl_switch`` one clock before it), and ``rdm_ictl`` drops the switch if
it has not applied it yet, so the step
changes with the ``ted`` strobe instead of at the target. The next commit
then starts from an idle controller and takes effect by the rules above.

Bank use (rdm_cfg_bank)
-----------------------

``rdm_cfg_bank`` gives ``o_free`` for each bank, and ``rdm_top`` passes the bit
of the inactive bank to ``i_spare_free``. A symbol counts for a bank when its
tag has a field other than ``FLD_NONE`` and that bank bit. A bank is free when
both of these hold:

- no word with such a symbol is between the synchronizer output and the
  demapper input (a count per bank, up for each such word leaving the
  synchronizer and down for each one entering the demapper, whose first stage
  is the last that reads the frame bank),
- the span of the bank has run out.

The span covers frames that the synchronizer has armed and still reads but
has not yet passed out. When the bank goes inactive and the synchronizer had
left its search (``sync_stat.state`` not ``SYNC_SEARCH``) while the bank was
active, the span is loaded with ``SPAN_WORDS`` (768 words, one frame of at
most 4,256 symbols plus the synchronizer delay of 100 words). It counts down by one for every word leaving the synchronizer and
every clock of ``i_dropout.active``, since the flush moves one word a clock
and cuts the frames behind it. It is cleared by the first word leaving the
synchronizer with a symbol of the new bank, because frames leave in the order
they were armed. In lock that word is the target start, so the span never
delays a commit in lock. If the synchronizer stayed in search since the last
flip, no span is loaded, so commits made before the first samples or during a
search are not held.

An assertion checks that the bank strobe writes only a free bank, and that the
counts neither overflow nor underflow.

Holding the other group (rdm_cfg_hold)
--------------------------------------

``carrier_cfg``, ``track_cfg``, ``eq_cfg`` and ``demap_cfg`` are read after the
synchronizer, between about 1,280 and 1,650 symbols behind it. ``rdm_regs``
loads them with the ``other`` strobe, when the target start leaves the
synchronizer, and a hold in ``rdm_top`` keeps the earlier value at each reader
until the target frame has reached it:

=============  ==============================  ======================================
Hold           Settings                        Switches after
=============  ==============================  ======================================
carrier        ``carrier_cfg``                 the feedforward output (``o_ff_*``)
track          ``track_cfg``, ``demap_cfg``    the carrier output (``o_tags``)
               of the tracking slicer
eq (gateway)   ``eq_cfg``, ``demap_cfg`` of    the equalizer output
               the equalizer slicer
demap          ``demap_cfg``                   the demapper input, plus 17 clocks
                                               (its latency)
=============  ==============================  ======================================

On an ``other`` strobe without ``o_apply_now`` the hold records the current
bank, which is the bank of the target, and keeps the value from before the
strobe. It passes the new value from the clock after the first valid word at
its point that holds a symbol of that bank and none of the other bank, so
the words of earlier frames never see the new value. Because a unit may read
a setting anywhere between its input and its output, each hold switches at
the output of its reader, and the words of the target frame that enter the
reader within its latency can still be processed with the earlier value. The
latency is at most 17 clocks (the demapper), which is about 113 symbols at
2.4 Gbaud and less than one word at 37.5 Mbaud, and the target frame begins
with its unique word and header (at least 112 symbols). An ``other``
strobe with ``o_apply_now`` passes the new value in the next clock at every
hold. ``EQ_TAP_SEL`` is not shadowed and bypasses the hold. The ``other``
settings read at the synchronizer or before it (``sync_cfg``,
``dropout_limit``, ``fll_cfg``) act on the strobe.

Reset
-----

Reset clears the state, ``pending``, ``done`` and every output. The first clock after reset accepts a request.

Assertions
----------

A group applies at most once per commit, ``done`` is never set while a commit
is placed or drained in lock, a commit starts only with ``i_spare_free``, the
target is never armed with the old bank, the switch is requested more than
LANES strobes before the target, ``o_switch_step`` stays stable while the
switch is requested, ``o_ictl_switch`` is high only while a commit is in
progress, and the bank flips within 8 clocks of its strobe. ``rdm_cfg_hold``
asserts that a commit in lock never loads it while it still waits for the
previous target.

Limitations
-----------

A timing slip between the decision and the target
moves the target frame by one symbol, and that frame is dropped by the slip
rule anyway.

Verification
------------

``dv/unit/commit`` drives the unit with a behavioural model of the
synchronizer flywheel (frames of 300 symbols armed 450 symbols ahead of its
input), the controller's strobe count (13 or 14 strobes per clock) and the
register bank (flip two clocks after the strobe), and checks against the
rules above:

=======================  ==============================================================
Run                      Content
=======================  ==============================================================
``unlocked``             request in the first clock after reset, all groups one clock
                         later, no cut, ``done``
``lead_r4``              requests 2 strobes inside the lead (target is the following
                         frame), and 26 and 200 strobes outside it, the target against
                         the rule, every group once, upstream groups in the order
                         front, derot, mfilt before ``ted``, and the target armed with
                         the new bank and the frame before it with the old one
``back_to_back``         a request while one is in flight stays pending, a third merges,
                         ``done`` only after the second
``step_rewrite``         the step is rewritten in the clock after an immediate request
                         and between the request and the switch of two commits in lock,
                         and the switched and ``ted`` group step must be the one of the
                         request clock, then a commit without a rewrite
``decim``                flush, rescale with shift 2, cut, and the hold of 64 placements
``lock_loss``            loss of lock in flight applies the rest at once
``dropout``              a dropout, loss and regain of lock, then a commit in lock,
                         which must be placed by the rule with no cut, with 3 output
                         words of 4 symbols before the target and 4 flush symbols
                         planted at the output that must not apply ``other``
``skew``                 breaks of the on-time and mid-symbol alternation of K = +1,
                         then -1, then +2, each between two commits in lock, which
                         must switch at strobe 2P + K
``reset_mid``            reset with a commit in flight, then a commit in lock
``upstream_thresholds``  two commits in lock, with no decimation and with two stages,
                         where the front-end, derotator and matched-filter groups must
                         apply no earlier than their own sample threshold before the
                         switch, and the decimator group with the front end
``reset_hold``           reset held with a request and a decimation change at the
                         inputs, every strobe and status output at rest in reset and
                         in the first clock after it
``drain``                a second request as soon as the bank flips starts only when the
                         frames of the old bank have passed a demapper 1,650 symbols
                         behind the output, and after a loss of lock with the old bank
                         in flight an immediate commit waits the same way
``watchdog``             ``rdm_dropout``, see its chapter
=======================  ==============================================================

The ``dropout_flip`` run of ``dv/unit/sync`` checks the synchronizer side of
a commit after a dropout (see its chapter).

The unit bench models ``i_spare_free`` from the frames it armed, every
``done`` of a commit in lock must come after the frame before the target has
passed the demapper, and every ``bank`` strobe must find the inactive bank
free.

Inside ``rdm_top``, the top-level ``ctrl_commit`` run of both builds commits
step changes in lock through the real synchronizer and controller and checks
that the step changes exactly at a frame start, within the lead, and never
reverts. The ``ctrl_commit_vector`` run of both builds (``_k2`` at decimation
4) commits a new step, matched-filter set and derotator frequency in lock, and
requires the derotator and the matched filter to take the new setting from
the vector that holds the target strobe or the one next to it. The vectors are
counted at the units' inputs and compared with the controller's placements,
and the bit-exactness of the captured symbols across the switch is not
compared. The front-end and decimator groups are not measured there.

Synthesized alone with the gateway parameters (``syn/synth.sh gateway OUT
rdm_commit``, tree ef372bd, ASAP7 slow corner, data pins, before placement),
the unit has 10,561 cells and 1,158 um2. The worst slack at 2,778 ps is +593 ps
on the path from ``i_next_sym`` through the target search to
``o_ictl_switch``, which takes 833 ps at each end. Inside the unit the worst
slack is +850 ps, on the samples-left multiply. This tree of the unit has not
been placed.
