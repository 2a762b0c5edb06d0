Output buffer
=============

The output buffer (``rdm_obuf``) sits between the demapper, which cannot be
stalled, and an AXI4-Stream master port whose ``tready`` may stay low for
hundreds of beats. It stores 512 beats in a one-port RAM and admits or drops
whole frames, so a frame leaves either complete or not at all. The gateway
build has one instance for the LLR stream (``DATA_W`` 240). The telemetry
build adds a second instance for the soft-symbol stream (``DATA_W`` 256),
which sees the same beats and applies the same rules on its own.

Ports
-----

==============  =========  ======================================================
Port            Direction  Use
==============  =========  ======================================================
``DATA_W``      parameter  payload width, at most 256
``i_valid``     in         beat valid, at most one beat per clock, no backpressure
``i_data``      in         beat payload
``i_info``      in         ``beat_info_t`` sideband of the beat
``o_tvalid``    out        AXI4-Stream valid
``i_tready``    in         AXI4-Stream ready
``o_tdata``     out        ``{zero, payload}``, payload in the low ``DATA_W`` bits
``o_tuser``     out        ``{abort, count[3:0]}``
``o_tlast``     out        last beat of a frame
``o_stat``      out        ``level``, beat slots reserved
``o_evt``       out        ``frame_out``, ``frame_drop`` and ``frame_abort`` pulses
==============  =========  ======================================================

Storage
-------

The RAM (``rdm_ram_1p``) has 256 rows of two beats. A beat is stored with its
payload, ``count``, ``last`` and ``aborted``. Rows are written whole, because
the RAM has no write mask, so the unit gathers two beats before it writes a
row. Every admitted frame starts in slot 0 of a fresh row and takes
``ceil(beats / 2)`` rows. When a frame ends in slot 0, the row is written at
once with slot 1 empty, so the last beat never waits for the next frame.

The RAM port does one access per clock. A write has priority and happens in
the clock after the row is complete. A read fetches one row into an output
queue of three rows and takes any clock without a write. One write serves two
input beats and one read serves two output beats, so an input beat and an
output beat can both be carried on every clock. The only extra access is the
write of a row whose slot 1 is empty, once per frame at most, and the output
queue absorbs it.

A frame of the largest size (2,048 data symbols, at most 257 beats) reserves
129 rows. At 2.4 Gbaud the input carries at most 0.83 words per clock, so a
stall of 256 clocks stores at most 213 beats, and the frame that is being
received and the next one still fit. The unit testbench checks this with
stalls of 256 clocks at least 1,500 clocks apart and finds no drop.

Admission
---------

Space is accounted in rows. ``used`` counts the rows reserved by admitted
frames that have not yet left the port. A row leaves when the handshake of its
last beat completes (slot 1, or slot 0 of a row whose slot 1 is empty).

A beat with ``i_info.first`` set starts a frame. The frame needs
``need = ceil(i_info.beats / 2)`` rows and is admitted when
``used + need <= 256``, with ``used`` taken at the start of that clock, so a
row that leaves in the same clock is not counted as free. An admitted frame
reserves its rows at once, becomes the open frame, and its first beat is
stored. A frame that is not admitted is dropped whole, ``o_evt.frame_drop``
pulses, and none of its beats is stored.

A beat with ``first`` clear is stored only when a frame is open and the beat's
``frame_id`` equals the open frame's. Any other beat is discarded without an
event, which removes the later beats of a dropped frame. The open frame closes
at its beat with ``last`` set. A frame with a single beat opens and closes on
the same beat.

An admitted frame always completes, and its beats may leave before its last
beat has arrived. There is never a partial frame on the port. A frame whose
last beat has ``aborted`` set leaves with the abort bit set in ``tuser`` on
that beat only. The abort bit of every other beat is zero.

Output port
-----------

``o_tdata`` is ``{(256 - DATA_W) zero bits, payload}``, ``o_tuser[3:0]`` is
``count`` (1 to 8), ``o_tuser[4]`` is the abort bit, and ``o_tlast`` is the
beat's ``last``. Beats leave in the order they were stored. Once ``o_tvalid``
is high it stays high, and ``o_tdata``, ``o_tuser`` and ``o_tlast`` stay
unchanged, until the handshake. ``o_tvalid`` depends on ``i_tready`` only
through the state that earlier handshakes changed.

Events and status
-----------------

All events are single-clock pulses in the clock after their cause.

=================  =============================================================
Output             Meaning
=================  =============================================================
``frame_drop``     a first beat was refused
``frame_out``      a beat with ``tlast`` completed its handshake
``frame_abort``    a beat with ``tlast`` and the abort bit completed its handshake
``o_stat.level``   ``2 * used`` as a registered value, 0 to 512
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

The reset is synchronous and active low. It empties the buffer, the output
queue and the open frame, sets ``used`` to zero and clears the events.
``o_tvalid`` is held low while ``i_rst_n`` is low, including the first clock of
reset, and a beat presented while ``i_rst_n`` is low is ignored. A beat in the
first clock after reset is handled as in any other clock. Beats that were in
the buffer at reset are lost, so a frame that was leaving is cut short on the
port. This is the only way the port can carry a partial frame.

The beats of a frame cannot stop early in this release except by reset. If
they did, the frame would stay open. Its stored beats would leave, then
``o_tvalid`` would stay low because the rest of the frame never arrives. Every
later first beat is dropped and counted while the frame stays open, and the
first such beat also closes the open frame to further beats, so that a later
frame whose ``frame_id`` matches modulo 16 can never fill it. Only a reset
clears that state.

The input is expected to send exactly ``beats`` beats per frame. Beats of the
open frame beyond its reserved rows are discarded. A frame that ends early
returns its unused rows to ``used`` when its last beat is stored.

A first beat with ``beats`` of zero is handled as if ``beats`` were one. Such
a beat never comes from the demapper.
