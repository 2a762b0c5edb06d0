Interpolation controller (rdm_ictl)
===================================

The interpolation controller places the interpolation instants of every valid
vector. It holds the position tau of the next instant, in samples from the
start of the current vector, and forms the prefix ``tau + j * s`` for ``j`` = 0
to ``LANES`` in parallel, where ``s`` is the effective half-symbol step. The
instants below ``LANES`` belong to the vector, and the first candidate at or
above ``LANES``, less ``LANES``, becomes the next tau. Only this recurrence
(add, compare, one-hot select) closes in one clock. The step is computed two
clocks ahead from the programmed step and the loop correction, and the
controller also keeps the sliding-window sum of the loop's phase increments
that the delay compensator in ``rdm_ted`` reads.

Ports
-----

=====================  =========  ==============================================
Port                   Direction  Use
=====================  =========  ==============================================
``i_cfg.step``         in         programmed half-symbol step H, u2.32 samples
``i_valid``            in         a matched-filter vector arrives
``i_dropout``          in         ``dropout_t`` from ``rdm_dropout``, only
                                  ``active`` is used
``i_corr``             in         loop correction c, s2.32 samples per step
``i_switch``           in         committed rate change requested (level, one
                                  clock ahead, registered before use)
``i_switch_step``      in         new step, u2.32, sampled with the request
``i_switch_strobe``    in         instant number of the switch, 32-bit unsigned
``o_switch_done``      out        one-clock pulse with the placement that applied
                                  the switch
``o_place_valid``      out        placement of one vector on the outputs
``o_count``            out        instants in the vector, 0 to ``LANES``
``o_parity``           out        kind of the first instant (0 on-time, 1 mid)
``o_base[j]``          out        base point of instant ``j``, 0 to ``LANES`` - 1
``o_mu[j]``            out        fraction of instant ``j``, u0.16
``o_strobe_cnt``       out        instants placed before the placed vector
``o_wsum``             out        window sum W, signed, 2^-32 samples
``o_evt.clamp``        out        the placed vector used a clamped step
=====================  =========  ==============================================

``o_place_valid``, ``o_switch_done`` and ``o_evt.clamp`` are one-clock pulses.
The other placement outputs change only at a placement and hold their values
until the next one. ``o_wsum`` changes in every clock.

Notation
--------

Values are two's-complement integers unless called unsigned. ``u2.32`` is an
unsigned number with 2 integer and 32 fraction bits, and ``s2.32`` the signed
number of the same width (34 bits). A cycle is the clock period in which a
value is presented on a port or held by a register. "At edge t" means the
rising edge that ends cycle t - 1 and starts cycle t, and a register written at
edge t holds the new value in cycle t. ``L`` is ``LANES`` and ``B`` is log2 L.
``floor`` rounds toward minus infinity.

Vector timing
-------------

A vector is received at the edge that samples ``i_valid`` = 1. The placement
of vector v is registered at the edge that receives vector v + 1, so
``o_place_valid`` is high in the following cycle together with the rest of the
placement. Idle clocks between vectors are allowed, and the controller never
stalls.

The first vector received after reset is held and nothing is placed. The
second vector received places vector 0 with ``o_count`` = 0, and tau and the
parity stay at their reset values. This keeps the interpolator from using a
window whose previous-vector samples are undefined after reset. From the third
vector on, every placement follows the recurrence below.

A dropout does much the same. In every cycle with ``i_dropout.active`` high no
vector is placed and the held vector is discarded, and a vector that arrives
in that cycle becomes the held vector. The first vector after the dropout is
held, and the second places it with ``o_count`` = 0, because its window would
reach into the samples before the gap. Unlike the placement after reset, the
instant grid keeps its phase across the gap, because the samples of a dropout
are lost while the symbol clock runs on:

- the discarded vector and the empty placement each coast, so tau and the
  parity move on as a placement by the recurrence below would move them (with
  no rate switch), but no instant is output and ``o_strobe_cnt`` counts none,
- the time that the gap lost beyond the vector period moves tau on when the
  first vector after the dropout arrives (see Lost time below).

tau, the parity, the step state and the counters otherwise carry on. A rate
switch not yet applied is dropped (see below).

``o_strobe_cnt`` of a placement is the previous placement's ``o_strobe_cnt``
plus its ``o_count``, and is 0 for vector 0. It wraps modulo 2^32, which is
the only wrap in the unit.

Lost time
---------

The time that a dropout lost is measured in clocks and converted with the
vector period and a hold step.

The controller counts the clocks since the last received vector (``since``,
saturating at 63, 0 in the clock after a vector). The interval of a vector is
``since + 1`` in its clock. A power-of-two interval from 1 to 32 that equals
the interval of the previous vector becomes the vector period ``Pv``, and with
it the increment ``u = L / Pv`` samples per clock. The decimator delivers a
vector every 2^k clocks, so ``Pv`` is 2^k once two vectors have arrived.

The hold step ``s_h`` is the placed step averaged over about 16,384
placements, so that it holds the symbol rate that the loop has found with
little of the noise of its correction. A register ``A`` (the average scaled by
2^14) is loaded with ``2^14 H_a`` by the first placement with instants, where
``H_a`` is the active step of that cycle, and every later such placement sets
``A = A + s - floor(A / 2^14)``, where ``s`` is the step that the placement
used. A placement that applies a rate switch, or a change of ``i_cfg.step``,
empties the average, and the next placement with instants loads it again.
``s_h = floor(A / 2^14)`` and its multiples ``j s_h`` are registered one clock
after ``A``. A clock offset therefore takes some 16,384 vectors after lock or
after a new step to reach ``s_h``.

In every clock without a vector in which ``since >= Pv - 1`` (a clock beyond the
period), with a period and an average known, the lost time ``R`` becomes
``R + u`` less the largest multiple ``2 j s_h`` (``j`` = 1 to L/2) that does not
exceed it. ``R`` is 0 in the clock after every vector. Because two steps hold
two instants, reducing ``R`` by them changes neither tau nor the parity.

At the edge that receives the first vector after a dropout (a vector while no
vector is held, after a cycle with ``i_dropout.active`` high), tau becomes
``tau + j s_h - R`` for the least ``j`` from 0 to 3 that makes it
non-negative, and the parity flips if ``j`` is odd. A gap of G input clocks at
decimation 2^k makes the vector interval across it ``G + 2^k``, so ``R`` is the
lost time ``G L / 2^k`` modulo two hold steps. With a noiseless signal and no
clock drift the instants after the gap fall where they would have fallen
without it, to within the lost time times the relative error of ``s_h``.

Step pipeline
-------------

Two step values are computed in every clock, whether a vector arrives or not.
``H_a`` is the active step and ``H_b`` the step of a pending or applied rate
switch (``sw_step`` below). With c the value of ``i_corr``:

1. At edge t + 1, from the values of cycle t:
   ``s_x = clamp(H_x + c)`` and ``k_x`` = 1 if the clamp changed the value,
   for x = a and b. ``H_x + c`` is formed exactly (36 bits signed), and
   ``clamp`` limits it to [2^32, 5 * 2^31] in units of 2^-32, which is 1.0 to
   2.5 samples. Both limits are inclusive, so a sum equal to a limit is not
   clamped.
2. At edge t + 2: ``M_x[j] = j * s_x`` for ``j`` = 0 to L, exact, and the
   clamp flags move along.
3. At edge t + 3 the placement uses ``M_a``, ``M_b`` and the flags.

A correction presented on ``i_corr`` in cycle t is therefore used by the
placement registered at edge t + 3.

``H_a`` is ``i_cfg.step`` until a rate switch is applied. From the edge that
applies a switch, ``H_a`` is ``sw_step``, and it returns to ``i_cfg.step`` at
the first edge at which ``i_cfg.step`` differs from its value in the previous
cycle. Because ``M_a`` lags ``H_a`` by two clocks, placements registered at
the two edges after the one that applies a switch take ``M_b`` and ``k_b`` in
place of ``M_a`` and ``k_a``.

Placement recurrence
--------------------

State: tau (unsigned, B integer and 32 fraction bits, always below L), the
parity bit ``par`` of the next instant, and the switch distance ``dist``
(below). A placement with pending-switch offset ``js`` (L when no switch is
live) computes, for ``j`` = 0 to L,

- ``P[j] = tau + M_a[j]`` for ``j <= js``,
- ``P[j] = tau + M_a[js] + M_b[j - js]`` for ``j > js``.

Every ``P[j]`` is exact, unsigned, with B + 2 integer and 32 fraction bits.
Then

- ``N`` = the least ``j`` >= 1 with ``P[j] >= L`` (``P[0] = tau < L``, so
  1 <= ``N`` <= L),
- ``o_count = N``, ``o_parity = par``,
- for ``j < N``: ``o_base[j] = floor(P[j])`` and ``o_mu[j]`` = bits 31 to 16
  of the fraction of ``P[j]`` (truncated, never rounded, so the base point
  can never move),
- for ``j >= N``: ``o_base[j] = 0`` and ``o_mu[j] = 0``,
- next tau ``= P[N] - L``, next ``par = par xor (N mod 2)``.

An instant at exactly L therefore belongs to the next vector at base 0 and mu
0. ``o_evt.clamp`` is 1 with a placement if a step it used was clamped: ``k_a``
when ``js`` > 0 or no switch is applied, and ``k_b`` when a switch is applied
in the vector. Each such placement counts as one clamp. Within one placement
the instants are strictly increasing, because every step is at least 1.0.

Committed rate switch
---------------------

The unit registers ``i_switch`` before any use, and the request level ``r`` of
cycle t is the value of ``i_switch`` in cycle t - 1 (0 in the first cycle after
reset). The commit sequencer presents ``i_switch`` one clock ahead of its own
request for this reason, so the switch instant does not move.

A request is taken at an edge that samples ``r`` = 1 when the previous cycle
had ``r`` = 0 and no request is in progress. That edge (a) loads
``sw_step = i_switch_step`` and the instant number ``i_switch_strobe``. At edge
a + 1 the unit loads ``dist = i_switch_strobe - n_a - N_a1`` modulo 2^32, read
as a signed 32-bit number, where ``n_a`` is the number of instants placed
before edge a + 1 (``o_strobe_cnt + o_count`` in cycle a) and ``N_a1`` is the
count of a placement registered at edge a + 1 (0 if none). From then on every
placement subtracts its ``N`` from ``dist``. The switch is live for the
placements registered at edge a + 3 and later, when ``M_b`` holds the new step.

A live placement uses ``js = dist`` if 0 <= ``dist`` < L, ``js = 0`` if ``dist``
< 0, and no switch (``js`` = L) otherwise. The switch is applied by this
placement if ``js < N``, which means instant number ``i_switch_strobe`` is
instant ``js`` of the vector. Instants up to ``js`` use the old step and every
later step is the new one, so the sequence is exactly what a
one-instant-at-a-time NCO produces that changes its step after instant
``i_switch_strobe``. ``o_switch_done`` is 1 with that placement and the request
ends. A switch instant that was already placed when the request went live
(``dist`` < 0) is applied after the first instant of the next live placement.

A request lasts while ``r`` stays high. If an edge samples ``r`` = 0 or
``i_dropout.active`` = 1 before the switch is applied, the
request is dropped at that edge, the placement registered at that edge does
not apply it, and ``H_a`` stays as it was. The sequencer lowers ``i_switch``
when it ends a commit on a loss of lock or a dropout, so a dropped switch can
never be applied later with the step of a commit that has since been replaced.
Because a new request needs a cycle with ``r`` = 0 first, it always
finds the previous one dropped or applied. A request is not taken at an edge
that samples ``i_dropout.active`` = 1.

Example (L = 16, tau = 0.5, c = 0, H = 1.2, switch to 1.6 with ``js`` = 4):
the instants are 0.5, 1.7, 2.9, 4.1, 5.3, then 6.9, 8.5, 10.1, 11.7, 13.3,
14.9, so ``o_count`` = 11 and the next tau is 0.5.

Window sum
----------

The controller reports to the compensator the phase that the loop adds to the
placed instants. In every cycle t the increment is ``inc(t) = n(t) * c(t)``,
exact and signed, where ``c(t)`` is ``i_corr`` in cycle t and ``n(t)`` is
``o_count`` if ``o_place_valid`` is 1 in cycle t and 0 otherwise. The window
sum is

``W(t + 1) = W(t) + inc(t) - inc(t - WIN)``, with ``WIN = LOOP_DELAY - 2``,

so ``W(t)`` is the sum of ``inc(t - WIN)`` to ``inc(t - 1)``. ``o_wsum`` is
``W`` in units of 2^-32 samples. The two clocks that the window leaves out are
the compensator's own recursion (``o_corr`` to ``W`` to ``o_corr``), so the
delay compensation is exact apart from that recursion. ``|W|`` is bounded by
``WIN`` times the largest increment in the window, at most ``WIN * L * 2^33``,
which fits ``o_wsum`` with margin, so W can neither wrap nor saturate. An
assertion checks the bound and that W equals the sum of the stored
increments.

Reset and latency
-----------------

=====================================  =========================================
Register                               Reset value
=====================================  =========================================
tau, ``par``                           0
held vector, primed and coast flags    0
``since``, the intervals, the period   0, no period known, no average
``R`` and ``A``
``o_place_valid``, ``o_switch_done``,  0
``o_evt``, ``o_count``
``o_strobe_cnt``                       0
increment history and W                0
switch request state                   idle, no switch applied
``r`` and its value one clock before   0
=====================================  =========================================

Reset must be held for at least three clocks so that the step pipeline is
filled from the reset state of ``i_corr`` and the configuration.

==============================================  =========
Path                                            Clocks
==============================================  =========
``i_valid`` of vector v + 1 to placement of v   1
``i_switch`` to the request level ``r``         1
``i_corr`` to the placement that uses it        3
``i_corr`` and ``o_count`` to ``o_wsum``        1
==============================================  =========

Timing budget
-------------

The one-clock loop at 360 MHz holds: the decode of ``js`` from the ``dist``
register and the offset selection of ``M_a[js]`` and ``M_b[j - js]`` (four
mux levels), a three-operand carry-save level, one carry-propagate add of B + 34
bits, the compare with L (the carry into bit B), the first-one detect over L
candidates and the one-hot select of the next tau, about 2.4 ns at the slow
ASAP7 corner. ``dist - j`` for every ``j`` is computed in parallel and picked
by the same one-hot select. The lost-time update (an add, L/2 compares with
the even multiples of ``s_h`` and a subtract), the average and the rejoin
select feed their own registers and tau's input multiplexer, outside the
recurrence. The clamp add and the multiples each take their own stage, and
``n(t) * c(t)`` (a 5-row array) with the W update fits one clock.

The request level ``r`` and every state that selects the split come from
registers, so ``i_switch`` reaches only its own register. A coast during a
dropout never switches, and it takes the next tau from its own first-one detect
over the unsplit candidates ``tau + M_a[j]``. ``i_dropout.active`` and
``i_valid`` therefore select between finished values (the placement enables
and tau's input multiplexer) and never reach the split.

The gateway instance (16 lanes) was synthesized alone on tree ef372bd with
``syn/synth.sh gateway OUT rdm_ictl`` and timed at the slow corner before
placement, with 833 ps of the cycle given to each port. The slacks of its
register groups are below.

=================================================  ==========
Endpoint                                           Slack, ps
=================================================  ==========
any register, from a port (``i_corr`` to W)        +487
any register, from a register (``dist_r`` to       +805
``o_mu``)
request level ``r``, from ``i_switch``             +1,853
any register, from ``i_dropout``                   +1,276
lost time ``R`` (``lost_r``)                       +1,254
tau (``tau_r``)                                    +845
switch distance (``dist_r``)                       +819
average ``A`` (``hold_r``)                         +826
=================================================  ==========

The worst path from a port is the window-sum update, whose ``i_corr`` comes
from a register in ``rdm_ted``. After detailed placement of the same tree
(``syn/pnr.sh gateway OUT rdm_ictl place``, with the SDC of that tree) the
worst setup slack at the slow corner is +182 ps with no failing endpoint,
against -214 ps on tree 358bfcb, where the path ran from ``i_switch`` through
the live decode to ``o_mu``. Hold at the fast corner still fails by 25 ps on
paths from ports straight into registers (``i_cfg`` to ``cfg_step_r``), which
come from the minimum input delay of the SDC and not from this unit. The
request register is fed straight from ``i_switch``, so it is one more path of
that kind. The unit was not taken through clock tree synthesis or routing.

Testbench
---------

The unit testbench (``dv/unit/ictl``) runs a gateway and a telemetry instance
side by side. Each has its own stimulus and a reference written from this
chapter: a one-instant-at-a-time NCO that advances an instant at a time with
the clamped step of each placement, switches its step after the switching
instant, and checks every placement output, the clamp and switch pulses and
``o_wsum`` in every clock. The window sum is also checked against ``WIN``
times the largest increment in the window.

======================  ======================================================
Run                     Content
======================  ======================================================
``random``              40,000 clocks of random steps, corrections with
                        clamps, idle clocks, configuration changes and rate
                        switch requests, early and late
``boundary``            steps 2.0, 1.0, 1.25 and 2.5 with idle clocks, so
                        instants land on base 0, base L - 1 and exactly at L
``switch``              the switch from 1.2 to 1.6 after instant 4 at 5.3 with
                        tau = 0.5 (11 instants, checked), a switch at a
                        vector's first instant, then random switches
``switch_edges``        steps of 1.0, 1.5 and 2.0, so instants fall on lane
                        boundaries, and switches placed 2L to 4L instants
                        ahead, covering a switch at the last instant of a
                        vector, at the first instant after the window wrap
                        and on a lane boundary (each counted and required)
``dropout``             random traffic with dropouts of 1 to 30 clocks and
                        rate switches, at least 10 dropouts, 10 coasted
                        vectors and 5 rejoins with lost time required
``withdraw``            requests lowered before their instant, dropouts
                        under a raised request, and new requests one clock
                        after a fall, at least 20 withdrawals, 5
                        replacements and 20 applied switches required
``strobe_count_1e7``    10^7 samples at H = 1.2, strobe count against the
                        sample count divided by 2H
``wsum_bound_1e7``      10^7 samples with a correction of 200 ppm plus noise,
                        window-sum bound by assertion and by the testbench
======================  ======================================================

The file ``runs_long`` holds the same two measurements at full length, and
both passed on this machine in both builds. ``strobe_count_1e9`` takes about
10 minutes: over 10^9 samples at H = 1.2 it counts 833,333,334 strobes, 0.32
symbols above the sample count divided by 2H. ``wsum_bound_1e8`` takes about
one minute over 10^8 samples at 200 ppm, and the largest ``|W|`` is below
2^29 against a bound of 20 L 2^33. The runs in ``runs`` take under a minute
together.
