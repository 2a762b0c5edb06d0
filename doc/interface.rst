Rouen-DEMOD interface
=====================

The block has one clock, one synchronous reset, a parallel sample input, an APB4
slave for control and status, a level interrupt and one AXI4-Stream master for
LLR beats. The telemetry build has a second AXI4-Stream master that carries the
same beats as 16-bit soft symbols. The two builds are the top-level modules
``rdm_gateway`` and ``rdm_telemetry``, both wrappers around ``rdm_top``.

Ports
-----

Every port is synchronous to ``i_clk``. Widths are named in ``rdm_pkg``.

=====================  =========  ==============  ===========================================
port                   direction  width           meaning
=====================  =========  ==============  ===========================================
``i_clk``              in         1               clock, near 360 MHz
``i_rst_n``            in         1               synchronous reset, active low
``i_smp_valid``        in         1               sample vector valid
``i_smp_re``           in         L x 12          in-phase samples, lane 0 oldest, s12
``i_smp_im``           in         L x 12          quadrature samples, lane 0 oldest, s12
``i_psel``             in         1               APB select
``i_penable``          in         1               APB enable
``i_pwrite``           in         1               APB write
``i_paddr``            in         16              APB byte address
``i_pwdata``           in         32              APB write data
``i_pstrb``            in         4               APB write byte strobes
``i_pprot``            in         3               APB protection, ignored
``o_prdata``           out        32              APB read data
``o_pready``           out        1               APB ready
``o_pslverr``          out        1               APB error
``o_irq``              out        1               interrupt, level, active high
``o_llr_tvalid``       out        1               LLR stream valid
``i_llr_tready``       in         1               LLR stream ready
``o_llr_tdata``        out        256             up to 40 LLRs of 6 bits, LLR 0 in bits 5:0
``o_llr_tuser``        out        5               {abort, count[3:0]}
``o_llr_tlast``        out        1               beat holds the last data symbol of a frame
``o_soft_tvalid``      out        1               soft stream valid (telemetry only)
``i_soft_tready``      in         1               soft stream ready (telemetry only)
``o_soft_tdata``       out        256             8 symbols of 16-bit I and Q (telemetry only)
``o_soft_tuser``       out        5               {abort, count[3:0]} (telemetry only)
``o_soft_tlast``       out        1               last beat of a frame (telemetry only)
=====================  =========  ==============  ===========================================

L is 16 in ``rdm_gateway`` and 4 in ``rdm_telemetry``. The gateway has no soft
stream ports. In the soft stream, symbol s of a beat has I in bits 32s+15:32s and
Q in bits 32s+31:32s+16.

Sample input
------------

A vector of L samples is taken on every rising edge of ``i_clk`` at which
``i_smp_valid`` is high. There is no backpressure, so the source must not hold a
vector back. Lane 0 is the oldest sample of the vector. Gaps in ``i_smp_valid``
are allowed and only delay the chain. Samples are ignored while ``i_rst_n`` is
low.

The block is specified for the following converter and channel conditions. The
tests drive each of them at its limit.

======================================  ==========================================
condition                               limit
======================================  ==========================================
input level, mean power per sample      256 LSB^2 (16 LSB RMS) to full scale
DC offset                               5% of full scale on each rail
IQ gain imbalance                       1 dB either way
IQ phase imbalance                      5 degrees either way
symbol-clock offset                     200 ppm either way
carrier offset at acquisition           2% of the symbol rate either way
Doppler rate                            10 kHz/s either way
group delay (gateway)                   all-pass coefficient 0.3
group delay (telemetry)                 all-pass coefficient 0.02 either way
======================================  ==========================================

Every input level in the range is acquired without software, from reset, after
a dropout and after a step of the level in mid-stream. A fade with valid high
holds the gains for up to 2^13 clocks, and a level that stays down longer is
then acquired (front-end chapter, Input level and fade). The frames received
while the in-band gain is held by a fade, while either gain stage is loud, or
while the in-band level is more than 6 dB below its target, leave with the
abort flag (front-end chapter,
Level flags).

With the DC offset and the IQ imbalance at their limits, the noiseless MER
after lock is below the 38 dB of the noiseless MER target in some runs, and no
MER is specified at these limits. The front end is then programmed with
tracking shifts of 6 (DC) and 2 (IQ) from reset, which the gear tracks at once
because they are below the acquisition shifts, then 8 and 4, 10 and 6, and 12
and 12, each committed after lock and held for 8 frames. With the MER taken
over 16 frames from about 61 us after reset in the gateway build and 219 us in
the telemetry build, where the measurement of ``impair_dc_iq`` and
``impair_all`` starts, 4 of 16 runs with random carrier phase and signs
measured 36.64 and 37.62 dB (gateway, 32APSK at B_L*T 5e-4) and 36.05 and
37.91 dB (telemetry, 8PSK at 1e-3). With the DC offset alone 8 of 16 runs
measured 37.13 to 37.95 dB, and without either condition the same runs
measure 38.1 to 41.1 dB with the shift sequence and 40.9 to 41.6 dB with the
reset front end (runs of ``impair_dc_iq`` with the MER summed over 16 frames,
run by hand). A converter whose offset and imbalance are
known can be run with both loops frozen once the gear tracks (front-end
chapter, Loop noise and the noiseless MER). The reset ``FRONT_CTRL`` and
``FRONT_GEAR`` are too slow for these limits. With them the noiseless MER
after lock stays between 13.7 and 15.5 dB (8PSK) up to 488 us after reset in
the telemetry build, and between 13.4 and 16.8 dB (32APSK, with bit errors) up
to 187 us in the gateway build (``impair_dc_iq`` without ``+front_ctrl`` and
``+front_track``, with ``+mer_windows`` set, run by hand).

The Doppler rate covers a low Earth orbit pass at Ka-band (about 8 kHz/s at
20 GHz for an orbit of 500 km at zenith). The derotator's ramp register removes
a known rate exactly, and without it the FLL's tracking stage follows the rate
on its own.

The group delay is that of a first-order all-pass
H(z) = (c + z^-1) / (1 + c z^-1) at the converter sample rate, with c the
coefficient in the table. The gateway's equalizer removes the intersymbol
interference that it leaves. The telemetry build has no equalizer, so the
limit there is the largest coefficient at which the noiseless 8PSK MER at
600 Mbaud, roll-off 0.10 is still 38 dB in every MER window of
``impair_all_ap02`` and ``impair_all_neg_ap02``. These runs hold the clock
offset (-200 ppm), the Doppler rate (-10 kHz/s, removed by the ramp register),
the DC offset and the IQ imbalance at their limits with one set of signs, the
front end programmed as above and the timing loop from the timing chapter's
table (B_L*T 1e-3). As without the all-pass, other signs and carrier phases
can take the noiseless MER over 16 frames below 38 dB at the limits of the
converter conditions, where no MER is specified. One run with every condition
of the table at its limit (a carrier offset of -0.92% of the symbol rate and
c = 0.02) measured 37.94 dB over 16 frames from 219 us after reset. A double-precision
calculation of the pulse after the all-pass and the raised-cosine response of
the two matched filters, sampled where the mean Gardner error is zero
(`scripts/allpass_isi.py`), gives 41.9 dB of MER for the interference alone at
c = 0.05, 39.5 dB at c = -0.05 and 32.9 dB at c = 0.3, because the detector
settles off the peak of the distorted pulse. The chain loses more than the
calculation predicts. Over the run's 6-frame window and eight
further windows of 4 frames, ``impair_all_ap02`` measures 38.44 to 40.47 dB at
c = 0.02 and ``impair_all_neg_ap02`` 39.17 to 40.53 dB at c = -0.02
(``make test-long``). The same windows measure 39.79 to 41.19 dB at c = 0 and
38.34 to 39.95 dB at c = -0.03, while at c = 0.03 one window falls to
37.72 dB, and at c = 0.05 and -0.05 the windows measure 36.41 to 38.46 dB and
36.12 to 37.86 dB (``impair_all`` and ``impair_all_neg`` with ``+allpass`` set
and ``+mer_windows=8``, run by hand).

AXI4-Stream masters
-------------------

A beat is transferred on a rising edge at which ``tvalid`` and ``tready`` are both
high. Once ``tvalid`` is high, ``tdata``, ``tuser`` and ``tlast`` stay stable and
``tvalid`` stays high until the beat is taken. ``tready`` may stay low for up to
256 beats without loss. Beyond the output buffer whole frames are dropped and
counted, and a partial frame is never emitted.

A beat carries the data symbols of one word, packed to the low end. ``count`` in
``tuser[3:0]`` is the number of symbols in the beat (1 to 8), and every symbol
takes ``LLR_PER_SYM`` (5) LLR positions whatever the modulation, with the unused
positions of a lower-order modulation set to zero. ``tuser[4]`` is the abort flag.
It is set only on the last beat of a frame, when the frame was cut short or marked
as aborted inside the block (a dropout, a cycle slip, or beats that stopped before
the frame's end). The flag does not mark the errors of a loop that is still
converging, because no frame is held back for it. A frame that starts before
timing and frame lock, or less than 20 / B_L*T symbols (20,000 at 1e-3) after
lock is regained following a dropout, a fade, a change of decimation or any
other loss of frame lock, can carry bit errors without the abort flag.
A frame cut short is completed up to the beat count that the
output buffer reserved for it with zero beats, so a cut frame never leaves
partial and nothing of a later frame is joined to it. ``tlast`` is set on the
beat that holds the last data symbol of the frame, or on the last zero beat of a
cut frame. The output buffer chapter of the unit specification gives the exact
rules.

A zero beat carries the ``count`` of the beat at the same place in the whole
frame. Beat k of a frame is the k-th word that holds its data symbols. With the
first data symbol in lane a of its word, N data symbols and pilot spacing P,
the data symbols form segments of P symbols (the last one shorter, and one
segment of N symbols without pilots), and each segment starts in lane a,
because a pilot block is 32 symbols long. A segment of n symbols fills
``ceil((a + n) / 8)`` beats: the first holds ``min(8 - a, n)`` symbols, the
inner ones 8 and the last ``(a + n - 1) mod 8 + 1``. A frame cut at a word
boundary in its data therefore still carries exactly N symbols. The exception
is a frame closed for a timing slip, which loses its last data symbol when the
next frame starts one symbol early (synchronizer chapter). It keeps its beat
count and carries the abort flag, but its last beat can hold one symbol less
than the layout gives, with ``count`` one less.

Each stream has its own output buffer of two-beat rows, 320 rows (640 beats) in
``rdm_gateway`` and 256 rows (512 beats) in ``rdm_telemetry``. A
frame of B beats, by the rule above, is admitted at its first data beat when the
rows reserved by earlier frames that have not yet left, plus ``ceil(B / 2)``, do
not exceed the buffer's rows. Otherwise the whole frame is dropped, none of its
beats leaves, and the drop is counted in ``CNT_OBUF_FRAME_DROP``
(``CNT_SOFT_FRAME_DROP`` for the soft stream). A reserved row is released
when the last beat it holds has been taken, and the unused rows of a frame that
ends early are released when it ends.

The largest frame has 320 beats: 2,048 data symbols, pilot spacing 32 and the
first data symbol off lane 0, so that each of the 64 segments fills 5 beats.
Without pilots the largest frame has 257 beats. The highest beat rate is one
beat per clock in ``rdm_gateway`` (0.834 at 2.4 Gbaud) and 0.25 in
``rdm_telemetry`` (0.209 at 600 Mbaud), reached in frames without pilots. The
worst case for a stall is a run of frames without pilots at the highest beat
rate, followed after a commit by a 320-beat frame whose first data beat arrives
in the last clock of the stall. With a stall of 256 clocks that starts with the
buffer drained to its own pipeline, the frame needs at most 289 rows in the
gateway and 193 in the telemetry build, and the buffers of both builds admit
it. The output buffer chapter gives the arithmetic. With a single
format the worst case is pilot spacing 32 and 2,048 data symbols, where every
frame whose first data symbol is off lane 0 has 320 beats (every other frame with
a unique word of 36 symbols). A longer stall, or stalls closer together than the
buffer drains (one beat per clock less the input beat rate), can drop frames,
each one whole and counted.

Interrupt
---------

``o_irq`` is the OR of the bits of ``IRQ_STATUS`` that are enabled in
``IRQ_ENABLE``. It is a combinational function of those two registers, so it
changes on the clock edge that changes either of them, and it stays high until
software clears the status bits or the enables.

Reset
-----

``i_rst_n`` is sampled on the rising edge of ``i_clk``. There is one reset for the
whole block. While it is low:

* ``o_pready`` is low, so no APB transfer completes,
* ``o_llr_tvalid`` and ``o_soft_tvalid`` are low,
* input samples are ignored,
* every register of the map is set to its reset value and both frame banks to
  the reset frame configuration, with bank 0 active,
* the capture returns to idle with no capture available, whatever it was doing,
  and the capture RAM keeps its contents but cannot be read until a new capture
  completes.

``o_pready`` is ``i_rst_n`` AND a ready flag that is set on the first clock edge
at which ``i_rst_n`` is high. ``o_pready`` is therefore low in every cycle in
which ``i_rst_n`` is low and in the first cycle after it rises, and high from then
on, apart from the wait state of a capture read. An APB setup phase may take
place in that first cycle, and its access phase completes in the cycle after it.
A transfer that is in its access phase when reset is asserted is held by the low
``o_pready`` and completes after reset against the reset register values,
provided the master keeps it on the bus.

APB4 slave
----------

The slave follows APB4 with 32-bit data and a 16-bit byte address. Every access
has zero wait states except a read of the capture window that returns a symbol,
which has exactly one. ``i_pprot`` is ignored.

The register is addressed, and the read data and error are decided, at the clock
edge that ends the setup phase. A read returns the register value at that edge,
and ``o_prdata`` and ``o_pslverr`` are driven during the access phase. A write
takes effect at the clock edge that ends the access phase. The slave samples the
address and control on every edge at which ``i_psel`` is high and no wait state
is pending, so an access phase that is extended by a low ``o_pready`` after reset
uses the address that is held during it.

A read of ``CAP_DATA_n`` while a capture is available starts a RAM read at the
edge that ends the setup phase. ``o_pready`` is low in the first cycle of the
access phase and high in the second, when ``o_prdata`` holds the symbol and the
transfer completes. A capture read that gives PSLVERR has no wait state.

Byte strobes are honoured on every register that can be written. A write with
``i_pstrb`` equal to zero changes nothing (it does not clear a counter, set a
request bit or clear a status bit) but still completes with the error checks
below. Where a field has a legal range, the range is checked on the value that the
register would hold after the write, built from the written bytes and the
unwritten bytes of the current value.

Access types used in the map:

======  ==============================================================================
type    behaviour
======  ==============================================================================
RO      read only, a write gives PSLVERR and changes nothing
RW      read and write, unused bits read 0 and ignore writes
W1C     read, and a write of 1 to a bit clears it
W1P     write 1 to a bit to request an action, reads return 0
WC      read, and any write with a strobe bit set clears the whole register
======  ==============================================================================

Errors
~~~~~~

A transfer that ends with ``o_pslverr`` high has no effect on any register, and
its read data is zero. PSLVERR is raised for:

==============================  ===============================================================
case                            register or range
==============================  ===============================================================
unmapped address                any address not listed in the map
misaligned address              ``i_paddr[1:0]`` not zero, read or write
write to a read-only register   every RO register and the capture window
illegal field value             ``FRAME_LEN``, ``FRAME_MODE``, ``DECIM``, ``MFILT_COEF_k`` (see their tables)
commit with an illegal step     ``CTRL.COMMIT`` written as 1 with ``i_pstrb[0]`` set while the shadow ``step`` is outside 1.0 to 2.5
capture window read             any read of ``CAP_DATA_n`` while ``CAP_STATUS.AVAILABLE`` is 0
==============================  ===============================================================

In the telemetry build a ``FRAME_MODE`` write that would leave ``modulation`` at
2 or 3 (16APSK, 32APSK) is an illegal field value.

Shadow set and commit
---------------------

Every configuration register is written into a shadow set, and a read returns the
shadow value. The units see only the active set, which is loaded from the shadow
set by a commit. Two registers are not shadowed and act on the edge that
completes their write: ``EQ_TAP_SEL``, which only selects the tap for readback,
and ``CAP_CTRL``.

Writing 1 to ``CTRL.COMMIT`` raises the commit request ``o_commit_req`` for the
one clock after the edge that completes the write. The commit sequencer
(``rdm_commit``, see the commit chapter of the unit specification) decides when
each group of active registers takes its shadow values and answers with one
strobe per group in ``i_commit_apply``. On every edge at which a strobe is high,
the active registers of that group are loaded from the shadow set as it stands
before that edge. Out of frame lock every strobe rises one clock after the
request, so with a request raised after edge c the whole active set is loaded on
edge c+2. In frame lock the sequencer targets one frame start and raises each
group's strobe at the clock that its chapter gives for that group.

The target of a commit in lock is the first frame start that is at least the
commit chapter's lead ahead of the timing controller at the request and that
the synchronizer has not yet armed. The synchronizer arms a frame once the
unique word of the frame before it has been checked. Counted at the sample
input, the target is therefore the first frame that starts after the request,
or the second when the first is already armed or starts within the lead.
Frames shorter than the latency from the sample input to that check can be
armed several frames ahead, and the target is then a later frame. Software
sees ``COMMIT_STATUS.IN_FLIGHT`` while the commit is placed and ``BANK``
change before the target frame is armed. ``DONE`` and
``IRQ_STATUS.COMMIT_DONE`` are set when the last word of the frames before the
target has entered the demapper, about 1,650 symbols after the target start
leaves the synchronizer, and ``IN_FLIGHT`` stays set until then. Frames from
the target on leave with the new configuration, and earlier ones with the old.

=========  ==================================================  =======================================
group      registers                                           active structure
=========  ==================================================  =======================================
front      ``FRONT_CTRL``, ``FRONT_DC``, ``FRONT_IQ``,         ``o_front_cfg``
           ``FRONT_AGC``, ``FRONT_GEAR``
decim      ``DECIM``                                           ``o_decim_cfg``
derot      ``DEROT_FREQ``, ``DEROT_RAMP``, ``DEROT_CTRL``      ``o_derot_cfg``
mfilt      ``MFILT_AGC_CTRL``, ``MFILT_AGC``,                  ``o_mfilt_cfg``
           ``MFILT_COEF_k``
ted        ``TED_KP``, ``TED_KI``, ``TED_COMP``,               ``o_ted_cfg``, ``o_ictl_cfg.step``
           ``TED_CTRL``, ``TED_LOCK``, ``ICTL_STEP_LO``,
           ``ICTL_STEP_HI``
bank       ``FRAME_UW_LO``, ``FRAME_UW_HI``, ``FRAME_LEN``,    inactive bank of ``o_frame_cfg``,
           ``FRAME_MODE``                                      ``o_bank`` inverted
other      ``DROPOUT``, ``SYNC_*``, ``CARRIER_CTRL``,          ``o_ictl_cfg.dropout_limit``,
           ``DEMAP_*``, ``EQ_CTRL``, ``EQ_RADIUS``,            ``o_sync_cfg``, ``o_carrier_cfg``,
           ``TRACK_*``, ``FLL_*``                              ``o_demap_cfg``, ``o_eq_cfg``,
                                                               ``o_track_cfg``, ``o_fll_cfg``
=========  ==================================================  =======================================

The step of the ted group is the exception to the strobe-edge rule. The
sequencer samples the shadow step in the clock in which the commit starts, and
the ted strobe loads that value, so the active step always equals the step at
which ``rdm_ictl`` switched.

A commit in lock ends early when frame lock is lost or a dropout starts before
its target frame start. Every group that has not applied yet applies at once,
the step included, and the rate switch scheduled at the target is dropped, so
the timing controller never switches at that target. The step keeps the
committed value until the next commit, which takes effect by the rules above
whether it comes in lock or out of lock.

``o_eq_cfg.tap_sel`` follows ``EQ_TAP_SEL`` directly. ``COMMIT_STATUS`` shows the
sequencer's ``i_commit_stat`` (``PENDING``, ``IN_FLIGHT``, ``DONE``) as it is at
the edge that ends the setup phase, and ``BANK`` is the current ``o_bank``.
``IRQ_STATUS.COMMIT_DONE`` is set by every rising edge of ``i_commit_stat.done``
through the event register stage below. ``DONE`` falls within two clocks after
the write of ``CTRL.COMMIT``, so a read of ``COMMIT_STATUS`` in those two clocks
can still show the previous commit's ``DONE``; software waits for the
interrupt or reads ``PENDING`` and ``IN_FLIGHT`` first. Requests that meet an earlier commit
are queued or merged by the sequencer as its chapter states.

The frame configuration is banked. ``o_frame_cfg[o_bank]`` is the active bank, the
synchronizer samples ``o_bank`` at each frame start, and units downstream of the
synchronizer select the bank per symbol from the tag. The bank strobe writes only
the inactive bank, and a commit starts only when no word tagged with the
inactive bank is left between the synchronizer and the demapper, so the bank
of a frame never changes while the frame is in the chain. In lock this holds
because each commit stays in flight until the frames before its target have
reached the demapper. Out of lock, after a commit that flipped the bank at
once, the next commit waits until a frame of the new bank has left the
synchronizer or 768 words have left it (a dropout clock counts as a word),
and until the words of the old bank have entered the demapper. If the
synchronizer stayed in search since the last flip, only the second condition
applies.

The other configuration structures are not banked. The settings of the
``other`` group that are read after the synchronizer (``o_carrier_cfg``,
``o_track_cfg``, ``o_eq_cfg`` and ``o_demap_cfg``) are held in ``rdm_top`` at
each reading unit, which takes the new values from the first word that holds
only target frame symbols at its output (at the demapper, at its input plus
its latency). Out of lock, and when a commit applies at once, the units take
them in the clock after the strobe. ``o_sync_cfg``, ``o_fll_cfg`` and the
dropout limit act on their strobe edge, and the other structures on the strobe
edge of their group.

The following orders are fixed where requests meet:

========================================================  ======================================================================
requests that meet                                        outcome
========================================================  ======================================================================
shadow write completing before a group's strobe edge      included in that group
shadow write completing on a group's strobe edge          not included (the strobe copies the value before that edge)
frame start in the cycle before the bank strobe edge      synchronizer samples the old ``o_bank`` and the old active bank
request while a commit is in flight                       starts when the frames before its target have entered the demapper
request while the inactive bank is still in the chain     waits until its words have entered the demapper (rules above)
``CTRL.COMMIT`` and ``CTRL.CNT_CLEAR`` in one write       both act
``ICTL_STEP_LO``/``HI`` write after the commit starts     not included, it waits for the next commit
lock loss or dropout before a commit's target             the commit applies at once and its switch at the target is dropped
========================================================  ======================================================================

Counters
--------

Every event field of an ``*_evt_t`` input, and ``i_dropout.start``, has a 32-bit
counter. A field of type ``evt_cnt_t`` adds its value (0 to 63) every clock, and
a one-bit field adds one per clock in which it is high. A counter saturates at
0xFFFFFFFF and never wraps. Event inputs are registered once, so an event sampled
on edge t is in the counter after edge t+1 and is seen by a read whose setup
phase ends at edge t+2 or later.

A counter is cleared by any write to it with a strobe bit set (the data is
ignored), or all counters at once by writing 1 to ``CTRL.CNT_CLEAR``. Let edge c
be the edge that completes the clearing write. Events sampled on edge c-1 or
later are kept in the counter, and events sampled on edge c-2 or earlier are
cleared, so no event is lost by a clear.

Interrupt status
----------------

Each bit of ``IRQ_STATUS`` is set by its event through the same register stage
as the counters, so an event sampled on edge t sets the bit on edge t+1. A bit
stays set until software writes 1 to it. When a W1C write and a new event for the
same bit meet, the bit stays set, by the same rule as the counters: an event
sampled on edge c-1 or later, where c completes the write, leaves the bit set.
Bits are set whatever ``IRQ_ENABLE`` holds, and the enable only masks ``o_irq``.
``COMMIT_DONE`` and ``CAPTURE_DONE`` come from state inside the block and are
set on the edge after the change that causes them (the rise of
``i_commit_stat.done`` sampled on edge t sets the bit on edge t+1, and the
capture sets ``CAPTURE_DONE`` on the edge after its last row is written).

Register map
------------

Offsets are byte addresses. Reset values are given for both builds where they
differ. Signed fields are two's complement. Every config field goes to the
structure named in its table, and its meaning, format and use are specified in
the unit's chapter of the architecture specification.

======================  ==========  ====================================================
range                   offset      group
======================  ==========  ====================================================
identification          0x0000      ``ID``, ``BUILD``
control                 0x0008      ``CTRL``, ``COMMIT_STATUS``, ``IRQ_STATUS``, ``IRQ_ENABLE``
status                  0x0100      lock, estimates, levels
front end               0x0200      ``front_cfg_t``
derotator               0x0220      ``derot_cfg_t``
timing controller       0x0240      ``ictl_cfg_t``, ``decim_cfg_t``
timing detector         0x0260      ``ted_cfg_t``
matched filter          0x0280      ``mfilt_cfg_t`` gain control
matched filter taps     0x0300      ``mfilt_cfg_t`` coefficients
synchronizer            0x0380      ``sync_cfg_t``
frame format            0x03A0      ``frame_cfg_t``
carrier recovery        0x03C0      ``carrier_cfg_t``
demapper                0x03E0      ``demap_cfg_t``
equalizer               0x0400      ``eq_cfg_t``
carrier tracking        0x0420      ``track_cfg_t``
frequency-locked loop   0x0440      ``fll_cfg_t``
capture control         0x0500      ``CAP_CTRL``, ``CAP_STATUS``
counters                0x1000      one per event field
capture window          0x8000      ``CAP_DATA_n``, 4,096 words
======================  ==========  ====================================================

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

======  =================  ======  =====================================================
offset  register           access  reset
======  =================  ======  =====================================================
0x0000  ``ID``             RO      0x52444D02
0x0004  ``BUILD``          RO      0x00000310 (gateway), 0x00000404 (telemetry)
0x0008  ``CTRL``           W1P     0x00000000
0x000C  ``COMMIT_STATUS``  RO      0x00000000
0x0010  ``IRQ_STATUS``     W1C     0x00000000
0x0014  ``IRQ_ENABLE``     RW      0x00000000
======  =================  ======  =====================================================

=================  ======  ================  ============================================
register           bits    field             meaning
=================  ======  ================  ============================================
``ID``             31:8    ``NAME``          0x52444D, ASCII "RDM"
``ID``             7:0     ``REVISION``      register map revision, 2
``BUILD``          7:0     ``LANES``         L, 16 or 4
``BUILD``          8       ``HAS_EQ``        equalizer built
``BUILD``          9       ``HAS_APSK``      16APSK and 32APSK allowed
``BUILD``          10      ``HAS_SOFT``      soft-symbol stream built
``CTRL``           0       ``COMMIT``        request a commit
``CTRL``           1       ``CNT_CLEAR``     clear every counter
``COMMIT_STATUS``  0       ``PENDING``       ``i_commit_stat.pending``, a request waits
``COMMIT_STATUS``  1       ``DONE``          ``i_commit_stat.done``, the frames before the last commit's target have reached the demapper
``COMMIT_STATUS``  2       ``BANK``          current ``o_bank``
``COMMIT_STATUS``  3       ``IN_FLIGHT``     ``i_commit_stat.in_flight``, a commit is being applied
=================  ======  ================  ============================================

``IRQ_STATUS`` and ``IRQ_ENABLE`` share one layout. The event of each bit is the
input field named, and the bit is set in any clock in which that field is
non-zero. Bits 31:20 read 0.

===  ===================  ===========================================================
bit  name                 set by
===  ===================  ===========================================================
0    ``TIMING_LOCK``      ``i_ted_evt.lock_gain``
1    ``TIMING_LOSS``      ``i_ted_evt.lock_loss``
2    ``FRAME_LOCK``       ``i_sync_evt.lock_gain``
3    ``FRAME_LOSS``       ``i_sync_evt.lock_loss``
4    ``HDR_FAIL``         ``i_sync_evt.hdr_fail``, frame dropped on a failed header
5    ``HDR_MISMATCH``     ``i_sync_evt.hdr_mismatch``, frame dropped on a header mismatch
6    ``TIMING_SLIP``      ``i_sync_evt.slip``, unique word one symbol off
7    ``SLIP_DROP``        ``i_sync_evt.slip_drop``, frame dropped around a timing slip
8    ``OBUF_DROP``        ``i_obuf_evt.frame_drop``, frame dropped at the full LLR buffer
9    ``OBUF_ABORT``       ``i_obuf_evt.frame_abort``, LLR frame completed with the abort flag
10   ``SOFT_DROP``        ``i_soft_evt.frame_drop``
11   ``SOFT_ABORT``       ``i_soft_evt.frame_abort``
12   ``SATURATION``       any saturation or clamp event, see the counter table
13   ``COMMIT_DONE``      rise of ``i_commit_stat.done``
14   ``MER_DONE``         ``i_demap_evt.mer_done``
15   ``UW_MISS``          ``i_sync_evt.uw_miss``
16   ``CYCLE_SLIP``       ``i_track_evt.slip``
17   ``DROPOUT``          ``i_dropout.start``
18   ``FRAME_DROP``       any frame lost: ``hdr_fail``, ``hdr_mismatch`` or ``slip_drop``
                          of ``i_sync_evt``, ``frame_drop`` of ``i_obuf_evt`` or
                          ``i_soft_evt``, ``i_track_evt.slip_abort``, ``i_sync_evt.cut``
19   ``CAPTURE_DONE``     the capture has written its last row
===  ===================  ===========================================================

Status
~~~~~~

Every status register is RO. Its value is the unit's status input at the edge
that ends the setup phase, so it has no reset value of its own. Unused bits read
0. A signed field narrower than 32 bits is not sign-extended unless stated.

======  ====================  =======  ==================================  =====================================
offset  register              bits     field                               source
======  ====================  =======  ==================================  =====================================
0x0100  ``LOCK``              0        ``TIMING_LOCK``                     ``i_ted_stat.lock``
0x0100  ``LOCK``              1        ``FRAME_LOCK``                      ``i_sync_stat.lock``
0x0100  ``LOCK``              5:4      ``SYNC_STATE`` (0 search, 1         ``i_sync_stat.state``
                                       acquire, 2 lock)
0x0100  ``LOCK``              11:8     ``FRAME_ID``                        ``i_sync_stat.frame_id``
0x0104  ``SYNC_HEADER``       11:0     ``LAST_HEADER``                     ``i_sync_stat.last_header``
0x0108  ``FRONT_DC_EST``      15:0     ``DC_RE``                           ``i_front_stat.dc_re``
0x0108  ``FRONT_DC_EST``      31:16    ``DC_IM``                           ``i_front_stat.dc_im``
0x010C  ``FRONT_IQ_EST``      15:0     ``IQ_GAIN``                         ``i_front_stat.iq_gain``
0x010C  ``FRONT_IQ_EST``      31:16    ``IQ_PHASE``                        ``i_front_stat.iq_phase``
0x0110  ``FRONT_AGC_EST``     15:0     ``AGC_GAIN``                        ``i_front_stat.agc_gain``
0x0114  ``DEROT_FREQ_EST``    31:0     ``FREQ``                            ``i_derot_stat.freq``
0x0118  ``MFILT_GAIN_EST``    15:0     ``GAIN``                            ``i_mfilt_stat.gain``
0x011C  ``TED_INTEG_LO``      31:0     ``INTEG[31:0]``                     ``i_ted_stat.integ``
0x0120  ``TED_INTEG_HI``      31:0     ``INTEG[33:32]``, sign-extended     snapshot, see below
0x0124  ``TED_METRIC``        15:0     ``METRIC``                          ``i_ted_stat.lock_metric``
0x0128  ``CARRIER_EST``       15:0     ``PHASE``                           ``i_carrier_stat.phase``
0x0128  ``CARRIER_EST``       31:16    ``AMP``                             ``i_carrier_stat.amp``
0x012C  ``MER_SIG``           31:0     ``SIG``                             ``i_demap_stat.mer_sig``
0x0130  ``MER_ERR``           31:0     ``ERR``                             ``i_demap_stat.mer_err``
0x0134  ``NVAR_EST``          15:0     ``NVAR``                            ``i_demap_stat.nvar``
0x0138  ``OBUF_LEVEL``        9:0      ``LLR_LEVEL``                       ``i_obuf_stat.level``
0x0138  ``OBUF_LEVEL``        25:16    ``SOFT_LEVEL``                      ``i_soft_stat.level``
0x013C  ``FLL_FREQ_EST``      31:0     ``FREQ``                            ``i_fll_stat.freq``
0x0140  ``FLL_STATE``         0        ``TRACKING``                        ``i_fll_stat.tracking``
0x0140  ``FLL_STATE``         1        ``INTERP_EN``                       ``i_fll_stat.interp_en``
0x0140  ``FLL_STATE``         31:16    ``RESIDUAL``                        ``i_fll_stat.residual``
0x0144  ``TRACK_EST``         15:0     ``PHASE``                           ``i_track_stat.phase``
0x0144  ``TRACK_EST``         31:16    ``FREQ``                            ``i_track_stat.freq``
0x0148  ``TRACK_UW_ERR``      15:0     ``UW_ERROR``                        ``i_track_stat.uw_error``
0x014C  ``EQ_STATE``          0        ``DD``                              ``i_eq_stat.dd``
0x014C  ``EQ_STATE``          1        ``ADAPTING``                        ``i_eq_stat.adapting``
0x014C  ``EQ_STATE``          2        ``FROZEN``                          ``i_eq_stat.frozen``
0x0150  ``EQ_TAP``            15:0     ``TAP_IM``                          ``i_eq_stat.tap.im``
0x0150  ``EQ_TAP``            31:16    ``TAP_RE``                          ``i_eq_stat.tap.re``
0x0154  ``FRONT_GEAR_STATE``  3:0      ``DC_SHIFT``                        ``i_front_stat.dc_shift``
0x0154  ``FRONT_GEAR_STATE``  7:4      ``IQ_SHIFT``                        ``i_front_stat.iq_shift``
0x0154  ``FRONT_GEAR_STATE``  11:8     ``STEP``                            ``i_front_stat.gear_step``
0x0154  ``FRONT_GEAR_STATE``  16       ``TRACKING``                        ``i_front_stat.gear_tracking``
======  ====================  =======  ==================================  =====================================

A read of ``TED_INTEG_LO`` also copies bits 33:32 of the integrator into a holding
register, and ``TED_INTEG_HI`` returns the holding register, so reading LO then HI
gives one consistent 34-bit value. The holding register resets to zero.

In the telemetry build the equalizer is not built, and ``EQ_STATE`` and
``EQ_TAP`` read the tie-off values of ``rdm_top`` (zero).

Front end
~~~~~~~~~

All RW, ``front_cfg_t``.

======  ===============  =======  ==================  ============
offset  register         bits     field               reset
======  ===============  =======  ==================  ============
0x0200  ``FRONT_CTRL``   0        ``dc_freeze``       0
0x0200  ``FRONT_CTRL``   1        ``dc_override``     0
0x0200  ``FRONT_CTRL``   7:4      ``dc_shift``        14
0x0200  ``FRONT_CTRL``   8        ``iq_freeze``       0
0x0200  ``FRONT_CTRL``   9        ``iq_override``     0
0x0200  ``FRONT_CTRL``   15:12    ``iq_shift``        12
0x0200  ``FRONT_CTRL``   16       ``agc_freeze``      0
0x0200  ``FRONT_CTRL``   17       ``agc_override``    0
0x0200  ``FRONT_CTRL``   23:20    ``agc_shift``       4
0x0204  ``FRONT_DC``     15:0     ``dc_re``           0
0x0204  ``FRONT_DC``     31:16    ``dc_im``           0
0x0208  ``FRONT_IQ``     15:0     ``iq_gain``         0
0x0208  ``FRONT_IQ``     31:16    ``iq_phase``        0
0x020C  ``FRONT_AGC``    15:0     ``agc_gain``        0x1000
0x020C  ``FRONT_AGC``    31:16    ``agc_target``      0x0800
0x0210  ``FRONT_GEAR``   3:0      ``dc_acq_shift``    10
0x0210  ``FRONT_GEAR``   7:4      ``iq_acq_shift``    10
0x0210  ``FRONT_GEAR``   11:8     ``gear_dwell``      11 (gateway),
                                                      13 (telemetry)
0x0210  ``FRONT_GEAR``   16       ``gear_restart``    0
======  ===============  =======  ==================  ============

Register reset values: ``FRONT_CTRL`` 0x0040C0E0, ``FRONT_DC`` 0, ``FRONT_IQ`` 0,
``FRONT_AGC`` 0x08001000, ``FRONT_GEAR`` 0x00000BAA in the gateway build and
0x00000DAA in the telemetry build. At decimation 2^5 software sets ``iq_shift``
to 15 (``FRONT_CTRL`` 0x0040F0E0), and the reset values serve every other rate
(front-end chapter, Loop gains). The gear restarts by itself after a dropout,
so ``gear_restart`` is needed only when the converter changes without one.

Derotator
~~~~~~~~~

All RW, ``derot_cfg_t``.

======  ===============  =======  ==================  ============
offset  register         bits     field               reset
======  ===============  =======  ==================  ============
0x0220  ``DEROT_FREQ``   31:0     ``freq``            0
0x0224  ``DEROT_RAMP``   31:0     ``ramp``            0
0x0228  ``DEROT_CTRL``   0        ``ramp_en``         0
0x0228  ``DEROT_CTRL``   1        ``ramp_clear``      0
======  ===============  =======  ==================  ============

Timing controller, decimation and dropout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ICTL_STEP_LO`` and ``ICTL_STEP_HI`` hold the half-symbol step H of
``ictl_cfg_t`` as u2.32. The reset value 0x1_33333333 is H = 1.2, that is 2.4
samples per symbol. The step is checked when a commit is requested, not when it is
written, because it spans two registers: a commit request while the shadow step is
below 0x1_00000000 (1.0) or above 0x2_80000000 (2.5) gives PSLVERR and raises no
request.

``DECIM`` holds the number of halfband stages in use, so the decimation is
2^``stages``. ``DROPOUT`` holds ``ictl_cfg_t.dropout_limit``, the number of
clocks for which the input valid may stay low before a dropout starts. A limit of
0 disables the watchdog.

======  =================  =======  ==================  ============  =========================
offset  register           bits     field               reset         check
======  =================  =======  ==================  ============  =========================
0x0240  ``ICTL_STEP_LO``   31:0     ``step[31:0]``      0x33333333    at commit
0x0244  ``ICTL_STEP_HI``   1:0      ``step[33:32]``     1             at commit
0x0248  ``DECIM``          2:0      ``stages``          0             0 to 5, else PSLVERR
0x024C  ``DROPOUT``        15:0     ``dropout_limit``   4096          none
======  =================  =======  ==================  ============  =========================

Timing detector and loop filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All RW, ``ted_cfg_t``. Bits 15:0 of ``TED_COMP`` are unused and read 0.

======  ===================  =======  ==================  ============
offset  register             bits     field               reset
======  ===================  =======  ==================  ============
0x0260  ``TED_KP``           15:0     ``kp_mant``         0x4000
0x0260  ``TED_KP``           21:16    ``kp_exp``          14
0x0264  ``TED_KI``           15:0     ``ki_mant``         0x4000
0x0264  ``TED_KI``           21:16    ``ki_exp``          22
0x0268  ``TED_COMP``         31:16    ``comp_sd``         0
0x026C  ``TED_CTRL``         0        ``hold``            0
0x026C  ``TED_CTRL``         1        ``clear``           0
0x026C  ``TED_CTRL``         2        ``average``         1
0x026C  ``TED_CTRL``         7:4      ``lock_win``        10
0x0270  ``TED_LOCK``         15:0     ``lock_on``         0x3000
0x0270  ``TED_LOCK``         31:16    ``lock_off``        0x2000
======  ===================  =======  ==================  ============

Register reset values: ``TED_KP`` 0x000E4000, ``TED_KI`` 0x00164000,
``TED_COMP`` 0, ``TED_CTRL`` 0x000000A4, ``TED_LOCK`` 0x20003000.

Matched filter
~~~~~~~~~~~~~~

All RW, ``mfilt_cfg_t``. ``MFILT_COEF_k`` at 0x0300 + 4k, k = 0 to 24, holds
``coef[k]`` in bits 15:0 as a two's complement value, where ``coef[24]`` is the
centre tap. Every coefficient resets to zero, so the filter outputs zero until
software loads a root-raised-cosine set. The in-band gain holds through that
time, because its loop takes a zero output as a fade.

Each coefficient has the range of its tap given below. A write that would leave
bits 15:0 outside that range gives PSLVERR and leaves the register unchanged. The
write is rejected rather than saturated so that software learns at once that a
set does not fit, instead of committing a filter with clipped taps. A read
returns the value held, sign-extended through bit 15, which is the value written.

========  =====  =====================
k         width  range of ``coef[k]``
========  =====  =====================
0 to 4    10     -512 to 511
5 to 13   11     -1,024 to 1,023
14 to 18  12     -2,048 to 2,047
19 to 21  13     -4,096 to 4,095
22        14     -8,192 to 8,191
23, 24    15     -16,384 to 16,383
========  =====  =====================

======  ====================  =======  ==================  ============
offset  register              bits     field               reset
======  ====================  =======  ==================  ============
0x0280  ``MFILT_AGC_CTRL``    0        ``agc_freeze``      0
0x0280  ``MFILT_AGC_CTRL``    1        ``agc_override``    0
0x0280  ``MFILT_AGC_CTRL``    7:4      ``agc_shift``       4
0x0284  ``MFILT_AGC``         15:0     ``agc_gain``        0x1000
0x0284  ``MFILT_AGC``         31:16    ``agc_target``      0x0800
0x0300  ``MFILT_COEF_0``      15:0     ``coef[0]``         0
...     ...                   ...      ...                 0
0x0360  ``MFILT_COEF_24``     15:0     ``coef[24]``        0
======  ====================  =======  ==================  ============

Register reset values: ``MFILT_AGC_CTRL`` 0x00000040, ``MFILT_AGC`` 0x08001000.

Synchronizer
~~~~~~~~~~~~

All RW, ``sync_cfg_t``.

======  ===================  =======  ==================  ============
offset  register             bits     field               reset
======  ===================  =======  ==================  ============
0x0380  ``SYNC_THRESH``      15:0     ``search_thresh``   0xCC00
0x0380  ``SYNC_THRESH``      31:16    ``check_thresh``    0x2000
0x0384  ``SYNC_CTRL``        3:0      ``miss_limit``      4
======  ===================  =======  ==================  ============

Register reset values: ``SYNC_THRESH`` 0x2000CC00, ``SYNC_CTRL`` 0x00000004. The
reset ``search_thresh`` keeps false search peaks on data rare for every unique-word
length from 16 to 64 at Es/N0 1 dB. The frame synchronizer chapter gives the rate.

Frame format
~~~~~~~~~~~~

All RW, ``frame_cfg_t``, banked as described under the commit. ``uw`` holds the
unique word, one bit per symbol.

======  ===================  =======  ==================  ============  =================================
offset  register             bits     field               reset         check
======  ===================  =======  ==================  ============  =================================
0x03A0  ``FRAME_UW_LO``      31:0     ``uw[31:0]``        0x1ACFFC1D    none
0x03A4  ``FRAME_UW_HI``      31:0     ``uw[63:32]``       0             none
0x03A8  ``FRAME_LEN``        6:0      ``uw_len``          32            16 to 64
0x03A8  ``FRAME_LEN``        27:16    ``data_len``        2048          1 to 2048
0x03AC  ``FRAME_MODE``       1:0      ``modulation``      0 (QPSK)      2 and 3 only with ``HAS_APSK``
0x03AC  ``FRAME_MODE``       8        ``pilot_en``        0             none
0x03AC  ``FRAME_MODE``       20:16    ``pilot_code``      31            none
======  ===================  =======  ==================  ============  =================================

A write whose resulting ``FRAME_LEN`` or ``FRAME_MODE`` value fails its check gives
PSLVERR and leaves the register unchanged. Register reset values: ``FRAME_LEN``
0x08000020, ``FRAME_MODE`` 0x001F0000.

Carrier recovery
~~~~~~~~~~~~~~~~

All RW, ``carrier_cfg_t``.

======  ===================  =======  ==================  ==============================
offset  register             bits     field               reset
======  ===================  =======  ==================  ==============================
0x03C0  ``CARRIER_CTRL``     0        ``ff_enable``       1
0x03C0  ``CARRIER_CTRL``     1        ``amp_enable``      0 (gateway), 1 (telemetry)
0x03C0  ``CARRIER_CTRL``     31:16    ``amp_target``      0x2000
======  ===================  =======  ==================  ==============================

Register reset value: ``CARRIER_CTRL`` 0x20000001 in the gateway build and
0x20000003 in the telemetry build. The gateway equalizer sets the gain itself,
so amplitude normalization starts off there (see the equalizer chapter).
``amp_target`` counts in half
output LSBs, so the reset value 0x2000 gives the output magnitude 4,096 that the
demapper takes as unit amplitude.

Demapper and MER
~~~~~~~~~~~~~~~~

All RW, ``demap_cfg_t``. ``DEMAP_RING`` holds the APSK ring ratios used by the
16APSK and 32APSK demapper.

======  ===================  =======  ==================  ============
offset  register             bits     field               reset
======  ===================  =======  ==================  ============
0x03E0  ``DEMAP_CTRL``       4:0      ``mer_win``         10
0x03E0  ``DEMAP_CTRL``       8        ``nvar_override``   0
0x03E0  ``DEMAP_CTRL``       31:16    ``nvar``            0x0100
0x03E4  ``DEMAP_RING``       15:0     ``ring1``           0x2900
0x03E4  ``DEMAP_RING``       31:16    ``ring2``           0x4500
======  ===================  =======  ==================  ============

Register reset values: ``DEMAP_CTRL`` 0x0100000A, ``DEMAP_RING`` 0x45002900.

Equalizer
~~~~~~~~~

RW, ``eq_cfg_t``. ``mode`` is 0 auto (CMA, then decision-directed once the
switch rule of the equalizer chapter holds), 1 CMA, 2 decision-directed and 3
off (centre tap only). ``restart`` is a level like the other control bits, so
software sets it, commits, then clears it and commits again. ``EQ_TAP_SEL`` is
not shadowed, and ``EQ_TAP`` shows the selected tap from the clock after the write
on. The registers are present in both builds and have no effect in the
telemetry build.

======  ===================  =======  ==================  ============
offset  register             bits     field               reset
======  ===================  =======  ==================  ============
0x0400  ``EQ_CTRL``          1:0      ``mode``            0
0x0400  ``EQ_CTRL``          2        ``freeze``          0
0x0400  ``EQ_CTRL``          3        ``restart``         0
0x0400  ``EQ_CTRL``          11:8     ``cma_shift``       10
0x0400  ``EQ_CTRL``          15:12    ``dd_shift``        9
0x0400  ``EQ_CTRL``          21:16    ``mer_shift``       6
0x0404  ``EQ_RADIUS``        15:0     ``cma_radius``      0x1000
0x0408  ``EQ_TAP_SEL``       3:0      ``tap_sel``         0
======  ===================  =======  ==================  ============

Register reset values: ``EQ_CTRL`` 0x00069A00, ``EQ_RADIUS`` 0x00001000,
``EQ_TAP_SEL`` 0.

``dd_shift`` must be 5 to 15. Smaller values are accepted and stored, but the
decision-directed loop with its delay of 22 words is then not stable for every
channel, and 0 to 3 diverge. The equalizer chapter gives the bound.

Carrier tracking
~~~~~~~~~~~~~~~~

RW, ``track_cfg_t``. ``slip_limit`` is a phase in units of 2^-16 of a turn.

======  ===================  =======  ==================  ============
offset  register             bits     field               reset
======  ===================  =======  ==================  ============
0x0420  ``TRACK_CTRL``       0        ``enable``          1
0x0420  ``TRACK_CTRL``       1        ``hold``            0
0x0420  ``TRACK_CTRL``       31:16    ``slip_limit``      0x1000
0x0424  ``TRACK_GAIN``       4:0      ``kp_shift``        6
0x0424  ``TRACK_GAIN``       12:8     ``ki_shift``        12
======  ===================  =======  ==================  ============

Register reset values: ``TRACK_CTRL`` 0x10000001, ``TRACK_GAIN`` 0x00000C06.

Frequency-locked loop
~~~~~~~~~~~~~~~~~~~~~

RW, ``fll_cfg_t``.

======  ===================  =======  ==================  ============
offset  register             bits     field               reset
======  ===================  =======  ==================  ============
0x0440  ``FLL_CTRL``         0        ``enable``          1
0x0440  ``FLL_CTRL``         1        ``hold``            0
0x0440  ``FLL_CTRL``         2        ``clear``           0
0x0440  ``FLL_CTRL``         3        ``track_only``      0
0x0444  ``FLL_GAIN``         4:0      ``pull_shift``      6
0x0444  ``FLL_GAIN``         12:8     ``track_shift``     10
0x0448  ``FLL_LIMIT``        15:0     ``interp_limit``    0x0200
======  ===================  =======  ==================  ============

Register reset values: ``FLL_CTRL`` 0x00000001, ``FLL_GAIN`` 0x00000A06,
``FLL_LIMIT`` 0x00000200.

Capture
~~~~~~~

The capture buffer holds 4,096 final soft symbols (16-bit I and Q) taken from
``i_cap_valid`` and ``i_cap_syms``, the words that leave carrier recovery. It is
a one-port RAM of 512 rows, and every valid word fills one row whatever its
tags, so symbol n of the capture is symbol n mod 8 of the (n div 8)-th word
captured.

``CAP_CTRL`` is not shadowed. A write with ``ARM`` set starts a new capture and
discards any earlier one (``AVAILABLE`` clears). With ``AT_FRAME`` 0, as it
stands after the write, the first word captured is the first valid word after
the edge that completes the write. With ``AT_FRAME`` 1 the capture waits
(``WAITING``) for the first valid word that holds a symbol tagged ``sof``, and
that word is row 0. ``SOF_LANE`` then gives the position of the ``sof`` symbol in
it, so the frame starts at capture symbol ``SOF_LANE``. With ``AT_FRAME`` 0
``SOF_LANE`` reads 0. A write with ``ARM`` set while a capture waits or fills
restarts it.

The capture is done on the edge that samples the word of row 511. ``FILLING``
clears and ``AVAILABLE`` sets on that edge, and ``IRQ_STATUS.CAPTURE_DONE`` is
set on the next. From then on each read of ``CAP_DATA_n`` returns symbol n, with I in
bits 31:16 and Q in bits 15:0, and one wait state. While ``AVAILABLE`` is 0 every
read of the window gives PSLVERR, with no wait state.

======  ================  ======  ========  ==================  ======
offset  register          access  bits      field               reset
======  ================  ======  ========  ==================  ======
0x0500  ``CAP_CTRL``      W1P     0         ``ARM``             0
0x0500  ``CAP_CTRL``      RW      1         ``AT_FRAME``        0
0x0504  ``CAP_STATUS``    RO      0         ``FILLING``         0
0x0504  ``CAP_STATUS``    RO      1         ``AVAILABLE``       0
0x0504  ``CAP_STATUS``    RO      2         ``WAITING``         0
0x0504  ``CAP_STATUS``    RO      6:4       ``SOF_LANE``        0
0x0504  ``CAP_STATUS``    RO      24:16     ``ROWS``            0
0x8000  ``CAP_DATA_n``    RO      15:0      Q of symbol n       --
0x8000  ``CAP_DATA_n``    RO      31:16     I of symbol n       --
======  ================  ======  ========  ==================  ======

``CAP_DATA_n`` is at 0x8000 + 4n, n = 0 to 4095. ``FILLING`` is 1 from the arming
write until the capture is done, including while it waits. ``ROWS`` is the
number of rows written by the current capture (0 to 511), and it reads 0 once the
capture is done. Reset leaves the capture idle (all of ``CAP_STATUS`` 0).

Event counters
~~~~~~~~~~~~~~

Counter n is at 0x1000 + 4n. Every counter is WC and resets to 0. The last
column marks the events that set ``IRQ_STATUS.SATURATION``.

===  ==========================  ===============================  ==========
n    register                    event                            saturation
===  ==========================  ===============================  ==========
0    ``CNT_FRONT_DC_SAT``        ``i_front_evt.dc_sat``           yes
1    ``CNT_FRONT_IQ_SAT``        ``i_front_evt.iq_sat``           yes
2    ``CNT_FRONT_AGC_SAT``       ``i_front_evt.agc_sat``          yes
3    ``CNT_FRONT_LOOP_SAT``      ``i_front_evt.loop_sat``         yes
4    ``CNT_DEROT_FREQ_SAT``      ``i_derot_evt.freq_sat``         yes
5    ``CNT_DEROT_MULT_SAT``      ``i_derot_evt.mult_sat``         yes
6    ``CNT_MFILT_OUT_SAT``       ``i_mfilt_evt.out_sat``          yes
7    ``CNT_MFILT_GAIN_SAT``      ``i_mfilt_evt.gain_sat``         yes
8    ``CNT_MFILT_LOOP_SAT``      ``i_mfilt_evt.loop_sat``         yes
9    ``CNT_ICTL_CLAMP``          ``i_ictl_evt.clamp``             yes
10   ``CNT_TED_INT_SAT``         ``i_ted_evt.int_sat``            yes
11   ``CNT_TED_LOCK_GAIN``       ``i_ted_evt.lock_gain``
12   ``CNT_TED_LOCK_LOSS``       ``i_ted_evt.lock_loss``
13   ``CNT_SYNC_FRAME_OK``       ``i_sync_evt.frame_ok``
14   ``CNT_SYNC_UW_MISS``        ``i_sync_evt.uw_miss``
15   ``CNT_SYNC_SLIP``           ``i_sync_evt.slip``
16   ``CNT_SYNC_SLIP_DROP``      ``i_sync_evt.slip_drop``
17   ``CNT_SYNC_HDR_FAIL``       ``i_sync_evt.hdr_fail``
18   ``CNT_SYNC_HDR_MISM``       ``i_sync_evt.hdr_mismatch``
19   ``CNT_SYNC_LOCK_GAIN``      ``i_sync_evt.lock_gain``
20   ``CNT_SYNC_LOCK_LOSS``      ``i_sync_evt.lock_loss``
21   ``CNT_CARRIER_ROT_SAT``     ``i_carrier_evt.rot_sat``        yes
22   ``CNT_CARRIER_REF_MISS``    ``i_carrier_evt.ref_miss``
23   ``CNT_DEMAP_LLR_SAT``       ``i_demap_evt.llr_sat``          yes
24   ``CNT_DEMAP_MER_DONE``      ``i_demap_evt.mer_done``
25   ``CNT_OBUF_FRAME_OUT``      ``i_obuf_evt.frame_out``
26   ``CNT_OBUF_FRAME_DROP``     ``i_obuf_evt.frame_drop``
27   ``CNT_OBUF_FRAME_ABORT``    ``i_obuf_evt.frame_abort``
28   ``CNT_SOFT_FRAME_OUT``      ``i_soft_evt.frame_out``
29   ``CNT_SOFT_FRAME_DROP``     ``i_soft_evt.frame_drop``
30   ``CNT_SOFT_FRAME_ABORT``    ``i_soft_evt.frame_abort``
31   ``CNT_DECIM_SAT``           ``i_decim_evt.sat``              yes
32   ``CNT_FLL_FREQ_SAT``        ``i_fll_evt.freq_sat``           yes
33   ``CNT_FLL_EST_SAT``         ``i_fll_evt.est_sat``            yes
34   ``CNT_FLL_STAGE``           ``i_fll_evt.stage_change``
35   ``CNT_TRACK_SLIP``          ``i_track_evt.slip``
36   ``CNT_TRACK_SLIP_ABORT``    ``i_track_evt.slip_abort``
37   ``CNT_TRACK_INT_SAT``       ``i_track_evt.int_sat``          yes
38   ``CNT_EQ_RESTART``          ``i_eq_evt.restart``
39   ``CNT_EQ_UW_RESTART``       ``i_eq_evt.uw_restart``
40   ``CNT_EQ_TAP_SAT``          ``i_eq_evt.tap_sat``             yes
41   ``CNT_EQ_ACC_SAT``          ``i_eq_evt.acc_sat``             yes
42   ``CNT_DEMAP_NVAR_SAT``      ``i_demap_evt.nvar_sat``         yes
43   ``CNT_DROPOUT``             ``i_dropout.start``
44   ``CNT_SYNC_CUT``            ``i_sync_evt.cut``
45   ``CNT_CARRIER_ZERO_REF``    ``i_carrier_evt.zero_ref``
===  ==========================  ===============================  ==========

``CNT_SYNC_CUT`` counts the frames that the synchronizer cuts on a dropout or
on a commit that changes the decimation. A cut frame that the output buffer had
already admitted is also counted by ``CNT_OBUF_FRAME_ABORT`` (and
``CNT_SOFT_FRAME_ABORT``). The soft-stream counters stay at zero in the
gateway build, and the equalizer counters in the telemetry build.

RAM wrapper
-----------

Every RAM of the block is an ``rdm_ram_1p`` (one port, ``DEPTH`` words of
``WIDTH`` bits, one clock of read latency). ``o_rdata`` is valid in the cycle
after a read (``i_en`` high, ``i_we`` low) and must be taken then, because a
macro does not hold it through later cycles. The read data after a write cycle is
undefined. In simulation the wrapper is a behavioural array that drives a
pseudo-random pattern on ``o_rdata`` in every cycle that does not follow a read,
so a user that takes the data late reads noise in its tests. The pattern comes
from a 32-bit state ``n`` that advances on every clock edge to
``n * 0x9e3779b1 + 0x7f4a7c15``, starting from the simulator's initial value.
Bits ``32c`` to ``32c + 31`` of the pattern loaded at an edge are
``n XOR (c * 0x6d2b79f5)``, with ``n`` the state before that edge, and the bits
from ``WIDTH`` up are dropped. Both products are taken modulo 2^32. A word that
has not been written reads as the simulator's initial value of the array.
Assertions check that ``i_en`` is known and that, with ``i_en`` high, ``i_we``
and ``i_addr`` are known and ``i_addr`` is below ``DEPTH``. They start at the second clock of the
simulation, because the wrapper has no reset and its users' control state is
random until their first reset edge.

With ``RDM_ASAP7`` defined, an array of more than 4,096 bits is built from ASAP7
``fakeram7`` macros and a smaller one stays in flops. The macro is chosen by
depth and width:

==================  ===========  =======================  ===================================
depth               width        macro                    tiling
==================  ===========  =======================  ===================================
up to 64            any          ``fakeram7_64x256``      ceil(WIDTH/256) side by side
65 to 256           up to 32     ``fakeram7_256x32``      one
65 to 256           33 or 34     ``fakeram7_256x34``      one
65 to 256           over 34      ``fakeram7_256x256``     ceil(WIDTH/256) side by side
over 256            up to 39     ``fakeram7_2048x39``     ceil(DEPTH/2048) stacked
over 256            over 39      ``fakeram7_256x256``     ceil(WIDTH/256) side by side, ceil(DEPTH/256) stacked
==================  ===========  =======================  ===================================

Stacked macros are selected by the upper address bits, and the read multiplexer
uses those bits registered with the read, so the latency stays one clock. Unused
width bits are written as zero and unused depth is never addressed.
