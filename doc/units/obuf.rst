Output buffer
=============

The output buffer (``rdm_obuf``) sits between the demapper, which cannot be
stalled, and an AXI4-Stream master port whose ``tready`` may stay low for
hundreds of beats. It stores beats in one-port RAM (640 beats in the gateway
build, 512 in the telemetry build) and admits or drops whole frames, so a frame leaves
either complete or not at all. The gateway build has one instance for the LLR
stream (``DATA_W`` 240). The telemetry build adds a second instance for the
soft-symbol stream (``DATA_W`` 256), which sees the same beats and applies the
same rules on its own.

Ports
-----

================  =========  ======================================================
Port              Direction  Use
================  =========  ======================================================
``DATA_W``        parameter  payload width, at most 256
``DROPOUT_WAIT``  parameter  clocks of dropout before an open frame is closed, 1024
``ROWS``          parameter  RAM rows of two beat slots, ``GW_OBUF_ROWS`` (320)
                             in the gateway, ``TM_OBUF_ROWS`` (256) in the
                             telemetry build, smaller only for formal proofs
``BANK_ROWS``     parameter  rows of the first RAM bank, 256 (a power of two),
                             smaller only for formal proofs
``i_dropout``     in         ``dropout_t`` from the dropout watchdog
``i_valid``       in         beat valid, at most one beat per clock, no backpressure
``i_data``        in         beat payload
``i_info``        in         ``beat_info_t`` sideband of the beat
``i_layout``      in         ``frame_layout_t`` of the beat's frame (first data
                             lane, data length, pilot spacing or 0), sampled
                             with a first beat
``o_tvalid``      out        AXI4-Stream valid
``i_tready``      in         AXI4-Stream ready
``o_tdata``       out        ``{zero, payload}``, payload in the low ``DATA_W`` bits
``o_tuser``       out        ``{abort, count[3:0]}``
``o_tlast``       out        last beat of a frame
``o_stat``        out        ``level``, beat slots reserved
``o_evt``         out        ``frame_out``, ``frame_drop`` and ``frame_abort`` pulses
================  =========  ======================================================

Storage
-------

The RAM has ``ROWS`` rows of two slots. Up to ``BANK_ROWS`` rows it is one
``rdm_ram_1p``. Above that the rows from ``BANK_ROWS`` up are a second
``rdm_ram_1p`` of ``ROWS - BANK_ROWS`` rows, selected by the top bit of the row
address, and the bank of a read is registered with it to select the read data.
``ROWS`` must then be at most ``2 * BANK_ROWS``. The gateway's 320 rows are two
``fakeram7_256x256`` and two ``fakeram7_64x256`` macros, two of each side by side
for the 494-bit row. A single RAM of 320 rows would take four
``fakeram7_256x256`` macros, because the wrapper stacks macros of one depth.
The telemetry buffers have 256 rows in two ``fakeram7_256x256`` macros each.

A slot holds either a beat,
with its payload, ``count``, ``last`` and ``aborted``, or a pad record, which
stands for a run of zero beats that completes a frame cut short (see below).
Rows are written whole, because the RAM has no write mask, so the unit gathers
two slots before it writes a row. Every admitted frame starts in slot 0 of a
fresh row, and a frame that ends in slot 0 has its row written at once with
slot 1 empty, so the last beat never waits for the next frame.

Completed rows enter a write queue of two rows, and the RAM port takes one
access per clock. A write has priority and happens in the clock after the row
is complete. A read fetches one row into an output queue of three rows and
takes any clock without a write. One write serves two input beats and one read
serves two output beats, so an input beat and an output beat can both be
carried on every clock. The extra accesses are the write of a row whose slot 1
is empty, once per frame at most, and the row of a pad record, and the output
queue absorbs them. Two rows complete in one clock only when a frame is closed
by a first beat that is itself a one-beat frame, and the write queue holds the
second row for a clock.

Sizing
------

The buffer must ride out a stall of 256 clocks without a drop for every legal
frame format, in both builds and in both streams of the telemetry build. Two
figures set its size: the largest beat count of a frame, which is reserved whole
at its first beat, and the highest beat rate, which fills the buffer during the
stall.

A frame with its first data symbol in lane ``a``, ``N`` data symbols and pilot
spacing ``P`` has one beat for every word that holds a data symbol. Its data
forms segments of ``P`` symbols (the last one shorter, and one segment without
pilots), each starting in lane ``a``, and a segment of ``n`` symbols fills
``ceil((a + n) / 8)`` beats. The count is largest for ``N`` = 2,048 with ``a``
not 0, because then every segment has one partial beat at each end. The
modulation does not change it, because every symbol has five LLR positions, and
words are 8 symbols in both builds.

==============  ========================================  ============  ==========
pilot spacing   largest frame (``N`` 2,048, ``a`` not 0)  beats         rows
==============  ========================================  ============  ==========
off             1 segment of 2,048 symbols                257           129
32              64 segments of 32 symbols, 5 beats each   320           160
64              32 segments of 64 symbols, 9 beats each   288           144
96              21 segments of 96 and one of 32           278           139
1,024           2 segments of 1,024 symbols               258           129
==============  ========================================  ============  ==========

Spacings from 128 to 992 give 272 down to 259 beats. The largest frame of any
legal format therefore has 320 beats and reserves 160 rows.

Every word that holds a data symbol is one beat, and the compactor passes at most
one word per clock. The step check admits 2.0 samples per symbol, so the gateway
can reach 8 symbols per clock, one beat per clock, in the data of a frame
without pilots (0.834 beats per clock at 2.4 Gbaud with a 200 ppm offset). The
telemetry build reaches 2 symbols per clock, 0.25 beats per clock (0.209 at 600
Mbaud). Pilot blocks only lower the rate.

The worst case is a stall whose last clock takes the first beat of a 320-beat
frame, while the frames before it have no pilots and arrive at the highest beat
rate (a commit at a frame boundary can change the spacing). At that first beat
the buffer holds the beats received during the stall and those of the write and
output queues at its start. The 256 clocks of the stall carry at most 256 words,
and 13 of them are the unique word (16 symbols) and header of the new frame,
which hold no data symbol. Because ``a`` is not 0, the frame shares its first
and last words with its neighbours, so there are 13 such words and not 14. The
table gives the rows at that first beat.

=====================================  ===============  ================
rows                                   gateway          telemetry
=====================================  ===============  ================
beats of the stall                     243, 122 rows    51, 26 rows
row shared with a beat before it       1                1
write queue, read and output queue     6                6
largest frame                          160              160
total                                  289              193
=====================================  ===============  ================

The telemetry build needs 193 rows and has 256. The gateway needs 289 rows and
has 320, the smallest depth above 289 that the macros give without a second
256-row pair. In the unit testbench the level at that first beat reaches 248
beats at one beat per clock, 204 beats at 0.834 and 52 beats at 0.25, and with
the new frame reserved it reaches 568, 524 and 372 beats, so no frame is
dropped. The 256-row instance of the same runs drops 15 of 60 frames in
``worst_gateway`` and 29 of 60 in ``worst_gateway_2g4``, where the stalls come
more often.

A depth of 512 rows would give a level of 1,024 beats, which does not fit the
10-bit level field of ``OBUF_LEVEL``. Packing the data symbols of a frame into
full words would hold the 320-beat frame in 256 slots, but it needs a symbol
funnel shifter at each side of the RAM to pack and to restore the word-aligned
beats of the interface, and the pad records would have to follow the layout in
symbols. The second bank keeps the beat format and the logic as they are.

A stall drains at one beat per clock less the input beat rate, so the budget
holds when the stall starts with no more than the queues above in the buffer.
Stalls that follow each other more closely, or last longer, fill the buffer, and
first beats that do not fit are dropped whole and counted.

The unit testbench places every stall so that it ends at the first beat of a
320-beat frame and checks that no frame is dropped (runs ``worst_gateway`` at
one beat per clock, ``worst_gateway_2g4`` at 0.834, ``worst_pilot32_gateway``
with pilot spacing 32 only, and ``worst_telemetry`` at 0.25 beats per clock with
both sizes). Run ``worst_long_stall`` stalls for 700 clocks and checks that
frames are dropped whole and that each drop pulses ``frame_drop``. The
testbench sends the pilot words of each layout as words without a beat, so the
beat timing follows the layout.

Admission
---------

Space is accounted in rows. ``used`` counts the rows reserved by admitted
frames that have not yet left the port. A row leaves when the handshake of its
last beat completes (slot 1, or slot 0 of a row whose slot 1 is empty, and for
a pad record the last of its beats).

A beat with ``i_info.first`` set starts a frame of ``B`` beats, where ``B`` is
``i_info.beats`` (a value of zero is taken as one). The frame needs
``ceil(B / 2)`` rows and is admitted when ``used + ceil(B / 2) <= ROWS``, with
``used`` taken at the start of that clock, so a row that leaves in the same
clock, or a frame closed in the same clock, is not counted as free. An admitted
frame reserves its rows at once, becomes the open frame with ``B`` beats left,
and its first beat is stored. A frame that is not admitted is dropped whole,
``o_evt.frame_drop`` pulses, and none of its beats is stored.

A beat with ``first`` clear is stored only when a frame is open and the beat's
``frame_id`` equals the open frame's. Any other beat is discarded without an
event, which removes the later beats of a dropped or closed frame. Every stored
beat takes one of the frame's beats left. The open frame closes at the first of
these stored beats:

* a beat with ``last`` set, which leaves as it came (a frame that ends before
  its reservation returns its unused rows),
* the beat that uses the last reserved beat, which leaves with ``tlast``, and
  with the abort flag if it did not carry ``last``,
* a beat with ``last`` and ``aborted`` set (an aborted end marker) while more
  than one beat is left, or with ``count`` zero. It is stored as a pad record
  for every beat left, itself included, and its own payload is not kept.

An admitted frame always completes within its reserved beat count, and its
beats may leave before its last beat has arrived. There is never a partial
frame on the port. The abort flag is set only on the last beat of a frame.

Frames cut short
----------------

Two more events close the open frame with a pad record for the ``L`` beats it
has left:

* a beat with ``first`` set while a frame is open. The pad record is stored
  first, and the new first beat is then admitted or dropped by the usual rule
  in the same clock,
* a dropout. ``i_dropout.start`` starts a count of clocks, which stops at
  ``DROPOUT_WAIT`` and returns to zero when ``i_dropout.active`` falls. In a
  clock with no input beat in which the count is at ``DROPOUT_WAIT`` and a
  frame is open, the frame is closed.

The runs ``stale``, ``dropout``, ``dropout_marker`` and ``dropout_after_whole``
of ``make test-obuf`` check these rules against a transaction model, the last
one with the dropout starting while the final beats of a whole frame are still
arriving, which must leave that frame whole.

A frame cut at the end of its data follows the same rules. The dropout starts
while the frame's beats are still arriving, because the chain still holds them,
and the synchronizer's aborted end marker then takes the place of one of the
frame's last beats. With more than one beat left, or with a count of zero, the
marker becomes a pad record for the beats left, and otherwise it is the frame's
last beat with the abort flag. Either way the frame leaves with exactly its
reserved beat count and the abort flag on its last beat. The runs
``cut_data_end`` (random backpressure) and ``cut_data_end_backlog`` (full-rate
input, 256-clock stalls and frames of up to 320 beats) check this, with the
marker in one of the last eight beats and the dropout starting up to 24 beats
before it. The testbench draws every frame
from a random layout (lane, length and pilot spacing) of the drawn beat count,
so the model checks the count of every zero beat against the layout.

The dropout rule waits because the frames received before the input stopped are
still in the chain when the dropout starts. The compactor's flush words carry
them, and the synchronizer's aborted end marker for the frame it was receiving,
to the output buffer within the wait, so a frame received whole is delivered
whole, the cut frame is closed by its marker, and the wait closes a frame only
when the marker never came. ``DROPOUT_WAIT`` must exceed ``FLUSH_WORDS`` plus the
latency of the chain from the compactor to the output buffer in clocks.

A pad record of ``L`` beats leaves as ``L`` beats with ``tdata`` zero. The
last of them has ``tlast`` and the abort flag. Each carries the ``count`` of
the beat at its place in the whole frame, by the layout rule of the interface
specification. The unit follows the frame's place in the layout from the
admitted first beat, one layout beat per stored beat, and keeps that place in
the pad record, so the output side continues from it one zero beat at a time.
When the layout is used up before the reserved beats, which only a beat count
that does not match ``i_layout`` can cause, the remaining zero beats carry 8.

``i_layout`` comes from ``rdm_obuf_layout``. It takes the lane of the first
data symbol, and the data length and pilot spacing of the frame's bank, from
the synchronizer's output word that carries the frame's beat count, while the
bank is still in use, and keeps them in a table of 16 entries indexed by frame
id until the frame's first beat reaches the output buffers. The table has the
same wrap rule as the frame ids (last section).

Output port
-----------

``o_tdata`` is ``{(256 - DATA_W) zero bits, payload}``, ``o_tuser[3:0]`` is
``count`` (1 to 8, from the layout for a zero beat), ``o_tuser[4]`` is the abort bit, and ``o_tlast`` is the
beat's ``last``. Beats leave in the order they were stored. Once ``o_tvalid``
is high it stays high, and ``o_tdata``, ``o_tuser`` and ``o_tlast`` stay
unchanged, until the handshake. ``o_tvalid`` depends on ``i_tready`` only
through the state that earlier handshakes changed.

A frame that has been closed at the input leaves with ``tlast`` within 4,096
clocks in which ``i_tready`` is high. An assertion checks this bound, and
another checks that a frame open when the dropout wait expires is closed on the
next edge.

Events and status
-----------------

All events are single-clock pulses in the clock after their cause.

=================  =============================================================
Output             Meaning
=================  =============================================================
``frame_drop``     a first beat was refused
``frame_out``      a beat with ``tlast`` completed its handshake
``frame_abort``    a beat with ``tlast`` and the abort bit completed its handshake
``o_stat.level``   ``2 * used`` as a registered value, 0 to ``2 * ROWS``
=================  =============================================================

Latency
-------

The latency depends on the traffic, and a beat is never reordered. The
figures below are the shortest possible, reached with ``i_tready`` high, no
competing access and room in the output queue.

==========================================  ==================================
From (cycle t)                              To
==========================================  ==================================
input beat that completes a row             first beat of that row on the port (``o_tvalid``), cycle t + 4
row write to the RAM                        row readable, cycle t + 1
input first beat refused                    ``frame_drop``, cycle t + 1
handshake of a beat with ``tlast``          ``frame_out`` (and ``frame_abort``), cycle t + 1
admission or row release                    ``o_stat.level``, cycle t + 1
==========================================  ==================================

The first beat of a frame therefore waits for the frame's second beat, or for
its own ``last``. The latency grows when a write takes the RAM port, when the
output queue is full or when ``i_tready`` is low.

Reset and corner cases
----------------------

The reset is synchronous and active low. It empties the buffer, the write and
output queues and the open frame, sets ``used`` to zero, clears the dropout
count and clears the events. ``o_tvalid`` is held low while ``i_rst_n`` is low,
including the first clock of reset, and a beat presented while ``i_rst_n`` is
low is ignored. A beat in the first clock after reset is handled as in any
other clock. Beats that were in the buffer at reset are lost, so a frame that
was leaving is cut short on the port. This is the only way the port can carry
a partial frame.

Frame identifiers wrap at 16, so a late beat of a closed frame would join an
open frame with the same identifier. The chain never holds beats of a frame
that far behind the frames after it.
