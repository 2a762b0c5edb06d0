Carrier recovery
================

Carrier recovery (``rdm_carrier``) has three sections. The feedforward section
estimates the carrier phase from the known symbols of every frame and removes
it from every point of the tagged words that the frame synchronizer delivers.
The frequency-locked loop beside it steers the derotator from the same known
symbols, and tells the feedforward section when pilot interpolation may be
used. The tracking section (its own chapter) follows the equalizer in the
gateway build and the feedforward section in the telemetry build, and trims
the residual phase with a decision-directed loop.

The unit is built from the following files.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``rdm_carrier``
     - the three sections, the path to and from the equalizer, and the
       frames closed before the loop confirmed its frequency or for an input
       level that was not steady
   * - ``rdm_carrier_fll``
     - frequency, stage rule, updates, status and events of the loop
   * - ``rdm_carrier_fll_est``
     - block sums, lag window, products and angle of the pull-in estimator
   * - ``rdm_carrier_ff``
     - delay line, table read, frames to close, symbol phases
   * - ``rdm_carrier_rotate``
     - scaling, rotation, output rounding and events
   * - ``rdm_carrier_tag``
     - tag analysis, known-symbol removal, line of each symbol
   * - ``rdm_carrier_tag_start``
     - frame length and whether a frame start is in step
   * - ``rdm_carrier_tag_sum``
     - block sums, reference distances and applied phases
   * - ``rdm_carrier_ref``
     - vectoring CORDIC, unwrapping, slip check, slopes, unique-word slope
       filter, gains, reference table, status
   * - ``rdm_carrier_cordic``
     - CORDIC in vectoring or rotation mode
   * - ``rdm_carrier_recip``
     - reciprocal by a linear seed and two Newton steps
   * - ``rdm_carrier_slope``
     - phase change times reciprocal distance
   * - ``rdm_carrier_pkg``
     - widths, the line and table-entry types
   * - ``rdm_carrier_track``
     - tracking section (chapter of its own)

Ports
-----

``rdm_carrier`` has the parameters ``WORD_PTS`` (16 in the gateway, 8 in the
telemetry build), ``HAS_EQ`` and ``HAS_APSK``, which it passes to the tracking
section.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - format
     - meaning
   * - ``i_cfg``
     - in
     - ``carrier_cfg_t``
     - feedforward settings
   * - ``i_fll_cfg``
     - in
     - ``fll_cfg_t``
     - loop settings
   * - ``i_track_cfg``, ``i_demap_cfg``
     - in
     - ``track_cfg_t``, ``demap_cfg_t``
     - tracking settings, passed to the tracking section
   * - ``i_frame_cfg``
     - in
     - 2 x ``frame_cfg_t``
     - configuration banks, selected per symbol by its ``bank`` tag
   * - ``i_dropout``
     - in
     - ``dropout_t``
     - the tracking section holds while ``active`` is set, and the loop from
       the word that carries the loss mark of this dropout until ``active``
       falls
   * - ``i_rescale``, ``i_rescale_shift``
     - in
     - 1 bit, 4-bit signed
     - scale the loop frequency by ``2^i_rescale_shift``
   * - ``i_lock_loss``
     - in
     - 1 bit
     - the frame synchronizer left frame lock (its ``o_lock_loss``), after a
       dropout with the first word received after the cut
   * - ``i_loss_mark``
     - in
     - 1 bit
     - with ``i_valid``, the word is the first received after a loss of frame
       or timing lock (the synchronizer's ``o_loss_mark``)
   * - ``i_cut_mark``
     - in
     - 1 bit
     - with ``i_loss_mark``, the loss came with a dropout
   * - ``i_loud_mark``
     - in
     - 1 bit
     - with ``i_valid``, the word was received while the input level was not
       steady (the synchronizer's ``o_loud_mark``)
   * - ``i_valid``, ``i_pts``, ``i_freq``, ``i_tags``, ``i_beats``
     - in
     - as ``rdm_carrier_ff``
     - tagged words from the frame synchronizer
   * - ``i_step``
     - in
     - ``STEP_W`` bits
     - the timing loop's half-symbol step that the word met at the
       synchronizer's input (``rdm_demap_sync`` ``o_step``)
   * - ``o_fll_freq``
     - out
     - ``FREQ_W`` bits, signed
     - loop frequency ``F``, to the derotator's ``i_fll_freq``
   * - ``o_ff_valid``, ``o_ff_pts``, ``o_ff_tags``, ``o_ff_beats``
     - out
     - as ``rdm_carrier_ff``
     - phase-corrected words, to the equalizer
   * - ``o_ff_loss_mark``
     - out
     - 1 bit
     - with ``o_ff_valid``, the output word carries the mark of ``i_loss_mark``
   * - ``o_ff_level_mark``
     - out
     - 1 bit
     - with ``o_ff_valid``, ``i_loud_mark`` of the same word, to the
       equalizer's ``i_level_mark``
   * - ``i_eq_valid``, ``i_eq_syms``, ``i_eq_tags``, ``i_eq_beats``
     - in
     - 8 x ``sym_t`` and sideband
     - equalized words (not used when ``HAS_EQ`` is 0)
   * - ``o_track_phase``
     - out
     - 16-bit signed
     - current phase of the tracking loop, to the equalizer
   * - ``o_valid``, ``o_syms``, ``o_tags``, ``o_beats``
     - out
     - 8 x ``sym_t`` and sideband
     - final soft symbols
   * - ``o_stat``, ``o_evt``
     - out
     - ``carrier_stat_t``, ``carrier_evt_t``
     - feedforward status and events
   * - ``o_fll_stat``, ``o_fll_evt``
     - out
     - ``fll_stat_t``, ``fll_evt_t``
     - loop status and events
   * - ``o_track_stat``, ``o_track_evt``
     - out
     - ``track_stat_t``, ``track_evt_t``
     - tracking status and events

When ``HAS_EQ`` is 1 the tracking section takes the equalizer's words. When it
is 0 it takes the on-time points of ``o_ff_pts`` with ``o_ff_tags`` and
``o_ff_beats``, and the equalizer inputs are ignored.

``o_track_evt.slip`` is the tracking section's slip event or ``o_slip`` of the
feedforward section, so a clock in which both pulse counts one slip. The
feedforward section takes ``i_slip_en`` and ``i_slip_limit`` from
``track_cfg.enable`` and ``track_cfg.slip_limit``.

The latency from ``i_valid`` to ``o_ff_valid`` is the feedforward section's
(fixed in words, below). The latency from the tracking section's input to
``o_valid`` is given in its chapter. In the gateway build ``o_valid`` follows
``i_eq_valid``, so the latency from ``i_valid`` to ``o_valid`` also includes
the equalizer's.

Frequency-locked loop (rdm_carrier_fll)
---------------------------------------

The frequency-locked loop (FLL) holds one frequency ``F`` (32-bit signed, the
derotator's units of ``2^-32`` cycle per sample) and drives it on
``o_fll_freq`` to the derotator's ``i_fll_freq``. It works in two stages. In
the pull-in stage it estimates the residual frequency of every frame from the
unique word, and from the unique word and header when the header decoded, with
a multi-lag estimator (Luise and Reggiannini) on 8-symbol block sums. In the
tracking stage it takes the phase advance between successive references of
the feedforward section. Pilot interpolation in the feedforward section is
enabled only in the tracking stage.

Frequencies inside the loop are per symbol. The residual ``r`` is signed in
units of ``2^-22`` cycle per symbol (2.4e-7 of the symbol rate), which is also
the unit of ``interp_limit`` and of ``fll_stat.residual``. The conversion to
the derotator's per-sample units is folded into the two gain shifts, so
software sets them from the samples per symbol ``sps`` after decimation. An
update changes the per-symbol frequency by ``g`` times the estimate, with
``g = sps 2^(3 - pull_shift)`` in pull-in and ``g = sps 2^(4 - track_shift)``
in tracking, and a pull-in estimate of at least ``4 interp_limit`` moves it
by ``3 g / 2`` unless the previous pull-in estimate had the other sign. A tracking update from a reference fewer than 512 symbols after
the previous one is scaled by ``L / 512`` for that distance ``L`` in symbols,
so that dense pilots do not raise the gain per symbol (Loop delay). The reset
values (6 and 10) give ``g`` = 0.41 and 0.05 at ``sps`` = 3.3. A pull-in gain
near 0.8 (``pull_shift`` = 5 at that ``sps``) brings 2% of the symbol rate to
the tracking stage in about four frames, and a tracking gain near 0.2
(``track_shift`` = 8) settles in a few tens of reference periods.

Known symbols
~~~~~~~~~~~~~

A symbol is known when it is tagged ``FLD_UW``, or ``FLD_HDR`` with
``hdr_known`` set. Its removal product ``z`` (18-bit signed, exact) is formed
as for a unique-word symbol of the feedforward section, with the bit ``b`` of
the symbol (``uw[k]`` or ``hdr_bit``) and the parity of its frame index ``k``.
The parity is ``(a - a_s) mod 2`` for position ``a`` and the position ``a_s``
of the last ``sof``, so it stays right past ``k`` = 127.

Runs and blocks
~~~~~~~~~~~~~~~

Run word 0 is the word that holds a symbol tagged ``sof``, in lane ``a_0``.
That word opens a run when its frame is in step (see the feedforward section's
reference rules) and the words have settled since the last pull-in update
(Settling). A frame that is not in step, the first after a search or one
started at a false peak, may be misplaced while timing settles, so it opens no
run. A run still open when the next frame starts is closed by the word of that
start if that frame is in step, with the ``n`` full blocks found so far, and is
discarded otherwise. A data field of a few symbols puts the next start in the
very word that would examine the first block that is not full, and before this
rule such runs were all discarded, so frames of 2 data symbols gave no estimate
at all. The run is cut into
blocks of 8 consecutive symbols from the ``sof`` symbol, so block ``i`` holds
lanes ``a_0`` to 7 of run word ``i`` and lanes 0 to ``a_0 - 1`` of run word
``i + 1`` (all of run word ``i`` when ``a_0`` is 0). Block ``i`` is examined
when run word ``i + 1`` is accepted, whatever ``a_0``. It is full when all 8
of its symbols are known. Full blocks are numbered ``i`` = 0, 1, ... in order.
The first block that is not full closes the run, and the number ``n`` of full
blocks before it (saturated at 31) goes with it. So the symbols after the last
full block never enter the estimate, and a header that did not decode closes
the run at the end of the unique word. A run closed with ``n`` below 2 gives
no estimate. A run open in a clock of the loop's dropout (below), or with a
pull-in update of ``F``, is discarded.

The block sum is ``B_i = (sum of z over the block) >>> 5``, 16-bit signed,
which cannot overflow because ``|z| <= 2^16``.

Pull-in estimator
~~~~~~~~~~~~~~~~~

With ``D`` = 4 lags, every full block forms

``W_i = B_{i-1} + ... + B_{i-D}``

where blocks before block 0 count as zero. ``W_i`` is 18-bit signed and is
kept as a running sum, ``W_{i+1} = W_i + (B_i - B_{i-D})``. The block product
is ``c_i = B_i conj(W_i)``, with real part ``B.re W.re + B.im W.im`` and
imaginary part ``B.im W.re - B.re W.im``, exact in 35 bits, and the run sum is

``C = sum over i of (c_i >>> 6)``

per rail, in 32-bit signed arithmetic that saturates (``est_sat``). ``C``
restarts at zero with block 0. Because ``|B| <= 2^14``, ``|W| <= 2^16`` and a
run holds at most 31 blocks, the sum stays below ``2^30`` and the saturation
cannot act on legal inputs.

When a run closes with ``n >= 2`` and carries signal (below), ``C`` goes to a
vectoring CORDIC that follows the rules of the feedforward section's vectoring CORDIC (below) with
35-bit registers, and its angle ``z`` read as 18-bit signed is ``A``, in
``2^-18`` cycle. For ``f`` cycles per symbol,
``A`` is about ``2^18 f m(n)``, where ``m(n)`` is the mean lag in symbols over
the block pairs of the run,

``m(n) = 8 (sum over d of d (n - d)) / (sum over d of (n - d))``, d = 1 to
min(D, n - 1).

The estimate is

``r_p = (A K(n)) >>> 16``, with ``K(n) = floor((2^18 den + num) / (2 num))``

where ``num`` and ``den`` are the two sums above. ``K`` is a constant table
(``K(2)`` = 131072, ``K(5)`` = 65536, ``K(20)`` = 53971). ``r_p`` is exact in
20-bit signed arithmetic. The estimator is unambiguous up to about 2.5% of
the symbol rate for runs of 5 blocks or more, and up to 6% for a run of 2.

Every full block also forms the symbol level
``V_i = (sum over the block of |z.re| + |z.im|) >> 5`` and the block level
``H_i = |B_i.re| + |B_i.im|``. Their run sums ``V`` and ``H`` restart with
block 0 as ``C`` does. The run carries signal when

``V >= 16 n`` and ``8 H >= 5 V``

(``SIGNAL_FLOOR_LOG2`` = 6 and ``COHERENT_NUM`` = 5 in ``rdm_carrier_fll_est``), and a run that does
not gives no estimate. The first rule is a floor at a mean of 64 in
``|z.re| + |z.im|`` per known symbol, about 40 dB below the known symbols of a
signal at the AGC targets (``CARRIER_EST.AMP`` near 4,200). It rejects a silent
fade, whose block sums sit at the floor of the shift, where the CORDIC would
return an arbitrary angle. The second rule asks the block sums to keep 5/8 of the symbol level.
Noise alone keeps about 0.35 of it, so a run over a fade that leaves noise at
the signal level still passes in 2.3% of runs of 2 blocks, in 0.24% of runs of
4 blocks and in none of 16 blocks. A signal at 6 dB always passes. At 1 dB the
rule drops 1.3% of the runs of 2 blocks (2.7% at 2% of the symbol rate) and
0.2% of the runs of 4 blocks. These rates come from a double-precision
simulation of the two rules over 200,000 runs each. The estimate of a run over
noise that passes has a random angle, and after a loss of frame lock the loop
holds it instead of applying it (Held estimates).

Tracking estimator
~~~~~~~~~~~~~~~~~~

Every reference ``g`` of the feedforward section whose step slope ``s_g``
is valid (``g`` linked) gives one tracking estimate. ``s_g`` is in
``2^-32`` cycle per half-symbol, so

``r_t = s_g >>> 9``.

A reference fewer than 1,024 half-symbols after the previous one
(``o_adv_near`` of the feedforward section) updates the loop with its step
``d_g`` (Phase format and unwrapping, 16-bit signed in ``2^-16`` cycle, on
``o_adv_step``) instead, which is ``s_g`` times the distance.

Updates
~~~~~~~

A pull-in estimate in the pull-in stage that is not held (Held estimates and
Fine updates), and a tracking estimate in the tracking stage, update the
frequency with the step

``delta_p = d + (d >>> 1)`` for ``|r_p| >= 4 interp_limit`` and ``delta_p =
d`` otherwise, with ``d = (r_p 2^13) >>> pull_shift``, where the larger step
is not taken when the previous pull-in estimate of the same pull-in stage had
the other sign than ``r_p``, so that the first estimate of a stage can take it

``delta_t = (s_g 2^5) >>> track_shift``, or ``(d_g 2^11) >>> track_shift``
for a reference fewer than 1,024 half-symbols after the previous one

each exact before it saturates to 32 bits (``est_sat``, which legal estimates
do not reach), and

``F = sat_32(F + delta)``, with ``freq_sat`` when the clamp acts.

Estimates are discarded, and ``F`` and the stage hold, while ``hold`` is set,
during the loop's dropout, and while ``enable`` is clear.

Without noise an update leaves ``1 - g`` or ``1 - 3 g / 2`` times the
estimate as residual. The larger step brings 1% of the symbol rate into the
range of the fine updates (below) in two updates for ``0.6 <= g <= 0.8``, the
gains that one ``pull_shift`` gives over 2.4 to 3.2 samples per symbol. A
change of sign shows that the last update overshot, so the larger step is not
taken then. For ``g > 1`` every update overshoots, so only the first estimate
of a stage takes the larger step and leaves ``|1 - 3 g / 2|``, and every later
update leaves ``|1 - g|`` (0.8 and then 0.2 at 4.8 samples per symbol with
``pull_shift`` 5, ``g`` = 1.2, which costs one estimate against the plain step,
while a larger step on every far estimate would leave 0.8 each time and keep
pull-in swinging for many frames). For ``2/3 < g <= 1`` the plain and the
larger step alternate, and for ``g <= 2/3`` every far estimate takes the
larger step. The worst case is therefore ``max(|1 - g|, |1 - 3 g / 2|)`` per
update for ``g <= 1``, at most 0.5 for ``0.5 <= g <= 1``, and ``|1 - g|``
above after the first update.

The loop's dropout starts with the first word after ``i_dropout.start`` that
carries ``i_cut_mark``, which is the first word received after the cut, and
lasts until ``i_dropout.active`` falls (at least that one clock). The words
received before the cut are still in the synchronizer's output delay and pass
the loop during the flush, so the loop estimates over them as over any other
words. A unique word received whole before the gap can therefore settle a
recheck that an earlier gap left pending, and the frame received before it
leaves without a provisional mark. The start of the loop's dropout also
discards the estimates still in the estimator's pipeline, as a pull-in update
does, because the hold can end before they come out. A dropout that ends no
frame lock sends no dropout mark, and the loop then does not hold, since only
untagged filler words reach it. A loss mark without ``i_cut_mark`` starts no
hold.

Fine updates
~~~~~~~~~~~~

In the pull-in stage a tracking estimate can also set ``F``. The step ``d_g``
is taken against the frequency of the word that ended reference ``g - 1``, so
``r_t`` is the residual against the ``F`` that word was derotated with, the
base of the estimate, whatever updates came after it. The loop reads the
frequency ``W`` of every input word on ``i_freq`` (with ``i_valid``) and
counts the clocks since a word came with a frequency other than the one before
it, up to ``FLL_BASE_CLOCKS`` = 32. The word that ends a reference block is on the
inputs ``REF_LAT`` = 28 clocks before the estimate of that reference, so at
each tracking estimate a full count makes the frequency of the last input word
the base of the next tracking estimate, and a count that is not full leaves
that base unknown. A pull-in estimate takes its base in the same way in the
clock in which it leaves the estimator, because every word of a settled run
carries one frequency. Reset, ``clear``, ``enable`` low, ``i_rescale``,
``i_lock_loss``, the loop's dropout and the ``sof`` of a frame that is not in
step make both the base in hand and the next one unknown, since the next
estimate may then come from a reference that follows one without an estimate.

``W`` is ``F`` plus the derotator's other terms, its frequency register and
ramp. The loop takes that other part ``O = (W - F) mod 2^32`` from the input
words once ``FLL_SETTLE_WORDS`` words have passed since ``F`` last changed and
the count above is full, and drops it at a rescale, ``clear`` or ``enable``
low, and when a word of another frequency comes after those 160 words, as when
the register is written or the ramp runs. Without ``O`` there is no fine
update.

A tracking estimate in the pull-in stage whose base ``B`` is known, taken
while no switch to tracking waits (Stage switch), is used when either

- no fine update is open, the switch is armed, ``B`` is the base of the
  arming estimate ``r_a``, and ``|r_t - r_a| < 2 interp_limit``, or
- a fine update is open, ``B`` is the word frequency of the ``F`` that it set
  (that ``F`` plus ``O``), and ``|r_t| < 2 interp_limit``.

A used estimate with ``|r_t| < interp_limit`` asks for the tracking stage
and leaves ``F`` to it. One with ``|r_t| >= interp_limit`` gives a fine
update, which sets

``F = sat_32(((B - O) mod 2^32) + ((s_g 2^4) >>> pull_shift))``

with the difference read as signed, which is a pull-in update by ``r_t`` at
the full resolution of ``s_g``, taken from the ``F`` of the base rather than
from the present one. ``fll_stat.residual`` takes ``r_t``
saturated to 16 bits. With ``|r_t| < 2 interp_limit`` the fine update also
asks for the tracking stage, which then waits for the words when the update
moved ``F`` by more than a tracking update (Stage switch). Otherwise the fine update is
open: the loop keeps the frequency that it set, and the next pull-in estimate
arms the switch but leaves ``F`` alone. A tracking estimate over that
frequency with ``|r_t| >= 2 interp_limit`` closes the open fine update and
leaves ``F`` as it is, and so do a pull-in update, a change of stage, reset,
``clear``, ``enable`` low, ``i_rescale``, ``i_lock_loss`` and the loop's
dropout. For the settle count and the estimator a fine update
is a pull-in update.

At 6 dB with a unique word of 32 symbols one pull-in estimate has a spread of
about the limit that ``P`` = 1,024 allows, and every pull-in update adds ``g``
times that noise to the residual, which then stays near the limit for several
frames. A tracking estimate over references a frame or a pilot spacing apart
is far less noisy, but it is ambiguous in steps of ``2^22 / d`` for
references ``d`` symbols apart (3,641 for the 1,152 symbols from a unique word
of 32 to the first pilot block with ``P`` = 1,024). An arming estimate over
the same base picks the step, and it picks a wrong one only when it is off by
more than ``2^22 / d - 2 interp_limit`` (2,429 for ``interp_limit`` = 606, four
times the spread at 6 dB). Because the update is taken from the base, it
replaces a noisy pull-in update made after the base instead of adding to it,
and a second estimate over the same base sets the same ``F`` again to within
its own noise. The residual against the new frequency is ``(1 - g) r_t``, at
most 0.4 of half the step for ``0.6 <= g <= 1.4``, so an estimate taken
against it is below ``2 interp_limit`` unless the step was wrong or the
estimate was disturbed. Such an estimate closes the fine update rather than
build another on it, and the pull-in estimates take over again. A fine update
that asks for the switch leaves at most ``|1 - g| 2 interp_limit`` of
residual, within ``interp_limit`` for ``0.5 <= g <= 1.5``, and an estimate
below the limit leaves its own ``r_t`` to the tracking stage. Changing ``F``
then would delay the switch by the settle count, and with it the first
interpolated frame by one frame in most cases.

The base of a tracking estimate is the frequency of a word that the loop
delay (below) placed before it, so it lags ``F`` by about two references in
the gateway and one in the telemetry build. An open fine update is therefore
followed by the estimate over the frequency that it set two references later
in the gateway and one or two in the telemetry build. The time to the first
interpolated frame is bounded in Confirmation bound. ``make acquire-sweep``
measures it from the first input sample on every acquisition channel of the
lists at 6 dB (unique word 32, ``P`` = 1,024, 221 per build): 9,048 to 19,124
symbols in the gateway and 8,728 to 18,824 in the telemetry build. Every run
of the loop bench sweep (``fll_pull_6db_uw32`` runs of the long list, 2.4 to
3.2 samples per symbol) reaches the tracking stage within the bench's bound
of 12,000 symbols, and ``fll_pull_6db_uw32_s48`` (``g`` = 1.2) within one
frame more.

Settling
~~~~~~~~

A pull-in update reaches the words at the input of ``rdm_carrier`` only after
the loop delay (below), which holds at most 142 words: the frame
synchronizer's 100 words and at most 42 words ahead of it, at one word per
clock. An estimate over words steered before an update counts that update a
second time. With frames shorter than the delay the pull-in stage then
overshoots and oscillates, as with 2 data symbols and a unique word of 16,
where the delay spans ten frames. The loop therefore counts the words accepted
since the last pull-in update or ``clear`` or ``enable`` low, and a frame opens
a run only when that count has reached ``FLL_SETTLE_WORDS`` = 160 at its
``sof`` word. Each pull-in update also discards the open run and the estimates
still in the pipeline, which are dropped for the 31 clocks after it. Reset
leaves the count settled, because the derotator has applied zero since its own
reset. Tracking updates and rescales do not restart the count, so the tracking
stage and its leave rule see every estimate. The switch to the tracking stage
also waits for the count (Stage switch). Frames of 1,700 symbols or more
lose no estimate, because the next frame starts more than 160 words after the
update of the previous one.

Confirmation bound
~~~~~~~~~~~~~~~~~~

A settled estimate follows every pull-in update within ``L + 1,700`` symbols
for frames of ``L`` symbols. That is the 160 words of the count (1,280
symbols), at most one frame to the next start, the unique word and header of
that frame with the block alignment (at most 168 symbols) and the 28 clocks
from its closing word to the update (at most 187 symbols at 6.67 symbols per
clock). Without noise each settled estimate is at most half the one before
for a pull-in gain ``0.5 <= g <= 1`` (Updates). With a residual within 2% of
the symbol rate (83,886) the ninth and tenth estimates are then below an
``interp_limit`` of 512, and the switch waits at most 160 words (1,280
symbols) after the update of the tenth. So the loop reaches its tracking stage and confirms
within ``10 (L + 1,700) + 1,280`` symbols of the first frame in step, the
second after a search. For the legal frames this is at most 19,420 symbols
(unique word 16, 2 data symbols, ``L`` = 114), 19,900 (unique word 64, 2 data
symbols) and 60,520 (unique word 64, N 2,048, P 32, ``L`` = 4,224). With
pilots the armed switch and the fine updates can confirm earlier. The bound assumes estimates
whose noise is well below ``interp_limit``. At low Es/N0 with a short unique
word the pull-in estimates alone rarely pass the limit twice in a row, and the
switch then comes from a fine update (Fine updates). The loop bench measures
the bound for the shortest frames (``fll_short_uw16``, ``fll_short_uw64``, ``fll_short_p32``).

For the acquisition frame of the lock target (unique word 32, N 2,048, P
1,024, ``L`` = 2,208 symbols) at 6 dB, with ``interp_limit`` 606 and
``pull_shift`` 5 over 2.4 to 3.2 samples per symbol (``0.6 <= g <= 0.8``),
the first interpolated frame starts within ``4 L`` = 8,832 symbols of the
first frame in step. Every frame in step gives a pull-in estimate at most 355
symbols after its start, because the count after the update of the frame
before ends earlier. Without noise the first two updates leave at most 1,678
of a carrier of 1% of the symbol rate (41,943). The first (larger) step leaves
at most 0.2 of it (0.1 at ``g`` = 0.6, an overshoot of 0.2 at ``g`` = 0.8),
and the second at most 0.2 of that. The third estimate arms the
switch, and the tracking estimate of the pilot reference of the same frame,
at most 1,371 symbols after its start, has the same base and resolves the
residual within its step of 3,641. Below the limit it asks for the switch,
which comes when the arming update has settled, 1,635 symbols into the frame,
so the fourth frame is interpolated. Otherwise it gives a fine update that
leaves at most 0.4 of the residual. The switch then comes 1,280 symbols after
it or with the estimate over the new frequency two references later, both in
the fourth frame, so the fifth frame is interpolated. The third estimate must
lie within ``2 interp_limit`` of the residual, about two standard deviations
of one estimate at 6 dB. Each estimate that does not costs one frame, so the
bound is ``5 L`` = 11,040 symbols with one such estimate.

Loop delay
~~~~~~~~~~

A change of ``F`` reaches the words at the input of ``rdm_carrier`` through
the derotator, the matched filter, the interpolator, the compactor and the
frame synchronizer, whose output delay holds 100 words (800 symbols). The
rest of that path takes about 42 clocks. A tracking update measures the
phase step against the frequency of the word that ended the previous
reference, ``L`` symbols before its own block ends, and it changes ``F``
``REF_LAT`` + 2 = 30 clocks after that end. The loop delay, from a change of
``F`` to the update that first measures it, is therefore about

``T = 800 + L + 72 c`` symbols

for ``c`` symbols per clock (6.67 in the gateway at 2.4 Gbaud, 1.67 in the
telemetry build at 600 Mbaud). In the tracking stage the loop is of first
order with the gain ``g_L = g min(1, L / 512)`` per update and a delay of
``D = T / L`` updates, which is stable for ``g_L < 2 sin(pi / (4 D + 2))``.
The gain per symbol is at most ``g / 512``, so the dense spacings, where the
delay spans many updates, keep their margin. The following figures are for
the gateway at 2.4 Gbaud with ``track_shift`` = 8 at ``sps`` = 2.4
(``g`` = 0.15).

.. list-table::
   :header-rows: 1

   * - pilot spacing ``P``
     - ``L`` (symbols)
     - ``D`` (updates)
     - ``g_L``
     - stability limit
     - margin
   * - 32
     - 64
     - 21.0
     - 0.019
     - 0.073
     - 3.90
   * - 64
     - 96
     - 14.3
     - 0.028
     - 0.106
     - 3.76
   * - 128
     - 160
     - 9.0
     - 0.047
     - 0.165
     - 3.52
   * - 256
     - 288
     - 5.4
     - 0.084
     - 0.263
     - 3.12
   * - 480
     - 512
     - 3.5
     - 0.15
     - 0.390
     - 2.60
   * - 1,024
     - 1,056
     - 2.2
     - 0.15
     - 0.571
     - 3.81
   * - none (unique word 32, N 2,048)
     - 2,176
     - 1.6
     - 0.15
     - 0.735
     - 4.90

A gain of 0.15 per update at every spacing, without the scaling, would be
unstable at ``P`` = 32 and 64 in the gateway (limits 0.073 and 0.106), and at
``P`` = 32 in the telemetry build (``D`` = 15.4, limit 0.099). The telemetry
build has the larger margins, because its delay in symbols is shorter.
The smallest margin lies at the spacing of 480, where the scaling ends, so
software keeps ``g`` well below the limit there, 0.39 in the gateway at 2.4
Gbaud and 0.47 in the telemetry build at 600 Mbaud.

Stage switch
~~~~~~~~~~~~

Reset puts the loop in pull-in with ``F`` = 0, and so do ``clear`` and
``enable`` low (in tracking when ``track_only`` is set). In pull-in the
following ask for the tracking stage:

- Two pull-in estimates in a row with ``|r_p| < interp_limit``.
- A tracking estimate with ``|r_t| < interp_limit`` while the switch is armed,
  when ``|r_a| < 2 interp_limit`` or ``|r_t - r_a| < 2 interp_limit`` for the
  arming estimate ``r_a``. A pull-in estimate that is not held arms the switch,
  and one that is held disarms it. A pull-in estimate held by an open fine
  update arms it.
- A tracking estimate used by the fine updates with ``|r_t| < 2
  interp_limit`` (Fine updates). Tracking estimates change ``F`` in pull-in
  only by fine updates.

A run of 2 blocks or more that closes without signal (Pull-in estimator)
restarts the count of estimates in a row and disarms the switch, in the clock
in which its estimate would have come. Without this, an estimate taken before
a fade would keep the switch armed through it, and a tracking estimate over
noise could then start the tracking stage.

A pull-in or fine update is large when it moves ``F`` by more than
``M = (interp_limit 2^14) >>> track_shift``, the tracking update of an
estimate at the limit (38,784 for ``interp_limit`` 606 and ``track_shift`` 8).
The loop moves to tracking in the first clock from the request on in which
no large update is made and the settle count (Settling) has filled since the
last large update. Every frame that starts in the tracking stage uses pilot
interpolation, and the count spans the loop delay, so the words of such a
frame were derotated with values of ``F`` no more than ``M`` apart, apart from
later tracking updates. While a request waits, ``F`` holds, because the
estimator opens no run before the count is full and the fine updates take no
estimate. A waiting request is dropped by ``i_rescale``, ``i_lock_loss``, the
start of the loop's dropout, ``clear`` and ``enable`` low, and it waits
through ``hold``. A request in the clock of a large update, as from a fine
update or from the second of two estimates in a row at 6 dB, waits 160 words,
and one from a tracking estimate after a large arming update waits for the
rest of them. With the acquisition frame (unique word 32, ``P`` = 1,024) the
arming estimate comes about 340 symbols into its frame, so a request of the
first pilot reference still switches before the next frame starts. At high
Es/N0 the last updates are small and the switch comes with the request.

The loop leaves tracking for pull-in in two cases, and never when
``track_only`` is set:

- ``i_lock_loss`` is high. This acts in any clock in which ``clear`` and
  ``enable`` low do not, also while the loop holds or rescales.
- The pull-in estimates of the tracking stage, each clipped to
  ``[-4 interp_limit, 4 interp_limit]``, are summed in sets of
  ``FLL_LEAVE_RUNS`` (64). A set whose sum ``Q`` has
  ``|Q| >= 2 FLL_LEAVE_RUNS interp_limit`` switches to pull-in in the clock
  after its last estimate, when the sum restarts at zero. So the loop leaves
  when the mean residual over 64 frames exceeds twice the limit.

A single estimate never moves the loop out of tracking. At 1 dB the pull-in
estimate is far too noisy for that: with a unique word of 16 symbols and a
decoded header its standard deviation is about 1,360 (3.2e-4 of the symbol
rate), so 45% of the estimates exceed ``2 interp_limit`` for the
``interp_limit`` of 512 used without pilots. The set rule averages that noise.
The standard deviation ``sigma_c`` of one clipped estimate and the
probability that one set leaves tracking on noise alone, ``2 Q(2 interp_limit
sqrt(64) / sigma_c)``, are as follows for QPSK at Es/N0 = 1 dB, zero residual,
a decoded header and ``interp_limit`` = 512. They come from a double-precision
simulation of the estimator (400,000 estimates for ``sigma_c``) and a Gaussian
tail for the set mean.

.. list-table::
   :header-rows: 1

   * - unique word
     - ``sigma_c``
     - false leave per set of 64 frames
     - the same with sets of 32
   * - 16 symbols
     - 1,202
     - 9e-12
     - 1.4e-6
   * - 32 symbols
     - 1,076
     - 3e-14
     - 7e-8
   * - 64 symbols
     - 879
     - 1e-20
     - 4e-11

A frame whose header did not decode gives an estimate over the unique word
alone (``sigma_c`` 2,006 for 16 symbols after clipping). Even a set made only
of such estimates would leave with a probability of 4e-5, and the clipping
bounds the weight of any one estimate. A real residual of ``4 interp_limit``
leaves tracking within two sets.

Each switch pulses ``stage_change`` in the first clock of the new stage,
clears the counts, the set and the waiting request and disarms. A return to the first stage by
``clear`` or ``enable`` gives no pulse. While the loop is active,
``track_only`` holds it in tracking, so after reset it moves there in the
first clock with ``stage_change``. ``interp_en`` and ``tracking`` are both 1
in the tracking stage. ``fll_stat.residual`` is the last estimate of the
active kind that updated ``F`` (``r_p`` in pull-in, ``r_t`` in tracking),
saturated to 16 bits, and ``fll_stat.freq`` is ``F``.

``interp_limit`` must lie below a third of the wrap limit of the pilot
interpolation, ``2^22 / (6 D)`` for the longest distance ``D`` in symbols
between two references of a frame. That is the distance from the unique word
to the first pilot block across the header, ``D = uw_len / 2 + 112 + P`` for
pilot spacing ``P``, which exceeds the ``P + 32`` between pilot blocks. The
limit is 598 for ``P`` = 1,024 and a unique word of 64 symbols (the reset value
512 meets it), 2,730 for ``P`` = 128 and a unique word of 32, and 3,971 for
``P`` = 32 and a unique word of 64. A higher limit lets the loop enter the
tracking stage with a larger residual. The slope filter then restarts with a
unique-word slope taken while ``F`` still moved, and the slip check over the
distance across the header can close frames as aborted, as seven frames of the
gateway with ``P`` = 32, a unique word of 64, a carrier of 1% of the symbol
rate and a limit of 8,192 show.
With the unique word alone the estimate is too noisy to pass a limit set for
``P`` = 1,024 twice in a row, so the switch then comes from a tracking
estimate.

The armed switch is there because at 6 dB, with a unique word of 32 symbols,
the spread of one pull-in estimate is about the limit that ``P`` = 1,024
allows, so two estimates in a row below the limit are rare. The phase advance
between references is far less noisy but is ambiguous in steps of
``2^22 / d`` for references ``d`` symbols apart, at least six times the limit
with pilots. The arming estimate only selects the right step. A wrong step
passes only with an arming estimate that is off by more than
``2^22 / d - 3 interp_limit``, at least three times the limit, through the
first test, and by more than ``2^22 / d - 2 interp_limit`` through the second.
The second test lets an arming estimate that noise has pushed past twice the
limit count once the residual is below the limit, which saves a frame at
6 dB. It leaves at most ``(|1 - g| + 2 g) interp_limit`` of residual after
the switch for the pull-in gain ``g``, because the arming estimate has
updated ``F`` before the words of the reference reach the unit. A
tracking estimate in the same clock as a pull-in estimate uses the armed state
and arming estimate before that estimate. Reset, ``clear`` and ``enable`` low
disarm.

Rescale and clear
~~~~~~~~~~~~~~~~~

``i_rescale`` sets ``F = sat_32(F 2^i_rescale_shift)``, an arithmetic shift
(floor) for a negative shift, and an update in the same clock is dropped,
as is the stage rule's count for an estimate in that clock.
``clear`` or ``enable`` low sets ``F`` to zero, returns to the first stage
and wins over a rescale and an update.

Frames before a confirmed frequency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop keeps a flag ``confirmed`` (``o_confirmed``). It is set in the clock
after any clock in which the loop is in its tracking stage, and it is cleared
by reset, by ``clear`` or ``enable`` low, by the set rule that leaves tracking
(in the clock of that switch) and by a failed recheck. ``i_lock_loss`` while
``confirmed`` is set starts a recheck (``o_recheck``). ``F`` is kept over the
gap, and the first pull-in estimate after it that is not held decides
whether ``F`` still fits the channel. The recheck passes when that estimate
has ``|r_p| < 2 interp_limit`` (``o_recheck_pass``) and fails otherwise
(``o_recheck_fail``), which clears ``confirmed``. ``clear`` and ``enable`` low
end a recheck without a result. The estimate decides the recheck also while
``hold`` is set, because a recheck does not move ``F``, and a loss of lock in a
hold (a change of decimation committed with the loop held) would otherwise
leave every later frame with a provisional mark. The loop's dropout still
defers the recheck to the first estimate after it.

``rdm_carrier`` marks every frame whose ``sof`` symbol is on its inputs
(``i_valid`` high) while ``enable`` is set. The mark is final when
``confirmed`` is 0 and provisional when ``confirmed`` is 1 and a recheck is
pending. Marks are kept by ``frame_id``, and a later ``sof`` with the same id
replaces them. A passed recheck drops every provisional mark, and a failed one
makes them final. When the ``eof`` symbol of a frame with either mark leaves
the feedforward section, ``o_ff_tags`` carry it with ``aborted`` set and the
marks are removed, so a frame that ends while its recheck is pending is closed.
The feedforward section itself (``rdm_carrier_ff``) is unchanged by this rule,
and the tracking section and the equalizer see the tag on their inputs. With
``enable`` low no frame is marked.

``clear`` acts on the derotator at once, while the words of the last frame
whose ``sof`` has passed the unit are still in the synchronizer's output
delay. In every clock with ``enable`` and ``clear`` set, the unit therefore
also gives a final mark to that frame (the ``frame_id`` of the last ``sof``
on its inputs, 0 after reset). A commit in lock applies ``clear`` two clocks
after the start of its target frame has passed, so the target frame is closed
as aborted along with the frames after it.

Such a frame is extrapolated in the pull-in stage from its unique word, or
with pilots from steps between pilot references that can wrap while the
residual exceeds the wrap rule, and neither the slip check nor the tracking
section can then tell a good line from a wrong one. Before this rule, with
pilots every 256 symbols and a carrier offset of 0.5% of the symbol rate
(``ctrl_dropout_cfo``), frames of the first acquisition after reset left the
block without ``aborted`` and matched no transmitted frame, and without pilots
at 1% (``ctrl_first_check_cfo1_unmatched``) four frames per build did.
``ctrl_dropout_cfo_unmatched`` and ``ctrl_first_check_cfo1_unmatched`` of both
builds fail on any such frame. The rule costs the frames of the first
acquisition after reset or ``clear`` up to the confirmation bound, and after
a dropout the frames of the next pull-in when the carrier moved by more than
twice the limit during the gap (``ctrl_dropout_jump``). The estimates after a
gap have the noise of any pull-in estimate, so at low Es/N0 a recheck can wait
for several estimates, or fail with the carrier in place, and the frames then
stay closed until the loop confirms again.

Held estimates
~~~~~~~~~~~~~~

In the pull-in stage with ``confirmed`` set, which follows a loss of frame
lock, a pull-in estimate with ``|r_p| >= interp_limit`` is held unless the
estimate before it was held as well and the two differ by less than
``interp_limit``. A held estimate does not update ``F``, leaves the open run
and the settle count alone, disarms the switch and does not end a recheck.
Every other estimate is taken and acts as in the rest of this chapter. The
loop keeps the last held estimate for the comparison and drops it at the
next estimate that is taken, at a run of 2 blocks or more without signal, at
``i_lock_loss``, at ``clear`` or ``enable`` low, and when the tracking stage
starts or ``confirmed`` is cleared. Two estimates therefore agree only when
they come from runs in a row.

A fade with valid high reaches the loop as runs at the arithmetic floor,
which give no estimate, and as runs of noise, a few of which pass the signal
test (Pull-in estimator) with a random angle anywhere in the estimator's
range, up to 6% of the symbol rate. Applied in full, one such estimate would
take ``F`` far outside the pull-in range. Held, it is dropped by the next
estimate of the signal. A carrier that really moved during the gap gives
estimates that agree, because a held estimate leaves ``F`` as it was, so it is
followed one estimate later than without the rule. Acquisition from reset or
``clear`` is not affected, because ``confirmed`` is 0 then.

For noise at the signal level and ``interp_limit`` = 512, an estimate that
passes the signal test lies below the limit, and is taken alone, in 0.23% of
runs of 2 blocks and 0.17% of runs of 4 blocks, and then moves ``F`` by less
than ``g interp_limit``. Two such estimates agree in 0.18% and 0.26% of pairs,
close to ``interp_limit`` over the range of a uniform angle. A noise run then
moves ``F`` further only when it and the run before it both pass the signal
test and agree, in 9e-7 of runs of 2 blocks and 1e-8 of runs of 4 blocks.
These rates come from a double-precision simulation of the estimator and the
signal test over 2,000,000 runs of each length.

The first estimates after a long fade can be off while the gain loops come
down from their limits. They are held as well unless two in a row agree.

Frames received at a loud level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A gain stage ahead of the interpolators whose output is far above its
target clips it on each rail, and ahead of the derotator the clipping moves
the phase of every point at a carrier offset. No reference sees this when the
level changes inside a frame, because the unique word and the pilots of that
frame can lie before the change. The level flags of the two gain loops mark
such words instead. ``rdm_top`` gives the complement of ``level_steady``
(front-end chapter, Level flags) to the synchronizer's ``i_loud``, which
passes the flag with each word through its output delay to ``i_loud_mark``.
The flag is set while either stage is loud (its level average more than four
times its target), while the in-band gain is held by a fade, and while the
in-band level average is more than 6 dB below its target.

A fade hold cannot tell a level step down from a fade when it starts, and it
holds the timing loop's integrator while the weaker signal is still there, so
the timing drifts. After the hold has run out the in-band gain winds up from
far below its target. Frames received in either state carry bit errors
without any other mark, and the same mark closes them. In the gateway build,
with 8PSK at Es/N0 20 dB and 3.22 samples per symbol, a step of the input by
-30 dB to 16 LSB RMS is marked for about 11,500 clocks (57,000 symbols), the
hold of 2^13 clocks and about 3,300 clocks of in-band wind-up. The wideband
gain goes on winding for about 14,000 clocks after that while the in-band gain
comes down to meet it, and nothing marks that time. The front end's DC
estimate takes the mean residual of the hold when the hold runs out
(front-end chapter, Level flags), because the unique-word and header line
that it learnt at the old level would otherwise sit 17 to 21 dB below the
weaker signal and leave single bit errors in the frames of that time.

``rdm_carrier`` keeps a third mark per ``frame_id``, the loud mark. An input
word with ``i_valid`` and ``i_loud_mark`` set gives it to the frame of every
symbol of that word whose field is not ``FLD_NONE``. A ``sof`` on the inputs
clears the loud mark of its ``frame_id`` before that, so the frame that
starts in a marked word is marked as well. When the ``eof`` symbol of a frame
with a loud mark leaves the feedforward section, ``o_ff_tags`` carry it with
``aborted`` set and the mark is removed, as for the other two marks. The
rule does not depend on the loop's ``enable``, and a gain loop that is frozen or
overridden raises no flag, so with both gains set by software no frame is
marked.

The flag is read when a word reaches the synchronizer, while the samples of
that word left the front end about 40 clocks earlier at one vector per clock,
and more with decimation. The flag reaches the words ahead of the clipped
samples at a step up, so the frame before a step can be closed as well, and
it clears a little ahead of the last loud samples, which by then are within
6 dB of the target. The level average follows the output over about 16
vectors, so a level that clips for a few vectors only is not marked. In
``ctrl_level_step_m30`` of the gateway build the input returns by +30 dB in
the header of a frame with both gains set for the low level. The wideband
gain, at its limit of 16, needs about 780 clocks to end the clipping, and the
frame of the step and the one after it carried 550 bit errors without
``aborted`` before this rule. With it, four frames of the gateway build and
three of the telemetry build are closed, and none carries a bit error.

Latency
~~~~~~~

Clocks are counted from the clock in which a word is on the inputs of
``rdm_carrier`` (``i_valid`` high).

.. list-table::
   :header-rows: 1

   * - event
     - clocks
   * - pull-in estimate formed, from the word that closes its run
     - 26
   * - ``F`` and ``o_fll_freq`` after a pull-in estimate
     - 2 (28 from the closing word)
   * - ``F`` after ``o_adv_valid`` of the feedforward section, in tracking
     - 2 (30 from the word that ends the block, which reaches the table after
       ``REF_LAT`` = 28)
   * - ``F`` after ``o_adv_valid`` of the feedforward section, fine update in
       pull-in
     - 2
   * - ``F`` after ``i_rescale``, ``clear`` or ``enable`` low
     - 1
   * - pull-in stage after ``i_lock_loss``
     - 1
   * - estimates dropped after a pull-in update
     - 31
   * - pull-in stage after the estimate that completes a set that leaves
     - 3
   * - ``fll_evt`` pulses
     - with the change of ``F`` or the stage they report

``i_dropout``, ``hold`` and ``enable`` act in the clock in which the update
would have been applied. ``F`` and ``interp_en`` reset to 0.

Feedforward section (rdm_carrier_ff)
------------------------------------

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

The delay line is one ``rdm_ram_1p`` of 80 rows of two words, 1,452 bits wide
in the gateway and 940 bits in the telemetry build (points, tags, beats, per
symbol its line and entry choice, the two entries of the word, its applied
phase and its applied frequency).

Ports
~~~~~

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
     - derotator frequency applied to the word
   * - ``i_step``
     - in
     - ``STEP_W`` bits
     - half-symbol step of the timing loop that travelled with the word
       (``rdm_demap_sync`` ``o_step``), top 18 bits used
   * - ``i_tags``
     - in
     - 8 x ``sym_tag_t``
     - per-symbol tags
   * - ``i_beats``
     - in
     - ``BEATS_W`` bits
     - beat count of the word
   * - ``i_interp_en``
     - in
     - 1 bit
     - pilot interpolation allowed, from the loop
   * - ``i_slip_en``, ``i_slip_limit``
     - in
     - 1 bit, 16 bits
     - slip check enabled (``track_cfg.enable`` in ``rdm_carrier``) and its
       limit (``track_cfg.slip_limit``)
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
     - saturation count, missing reference and rejected reference, per clock
   * - ``o_known_*``, ``o_sof_*``
     - out
     - per symbol ``z`` and flags
     - known symbols for the loop, one clock after the inputs
   * - ``o_adv_valid``, ``o_adv_slope``, ``o_adv_step``
     - out
     - 1 bit, 32-bit signed, 16-bit signed
     - step slope ``s_g`` and step ``d_g`` of every linked reference that is
       not a slip, in the clock of its table write
   * - ``o_slip``
     - out
     - 1 bit
     - a reference found a cycle slip, in the clock of its table write

Delay and latency
~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~

The unit counts symbols from reset. Symbol ``j`` of word ``n`` has position
``a = (8 n + j) mod 2^16``. The frame position ``k`` restarts at 0 on a symbol
tagged ``sof`` and counts up from there (it saturates at 127, which is beyond
any unique word). The pilot index counts ``FLD_PILOT`` symbols modulo 32 and
restarts at 0 in every word that holds a ``sof``. The configuration of a symbol
is ``i_frame_cfg[tag.bank]``.

Frame starts
~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~

A block is the unique word of a frame or one pilot block. A symbol belongs to a
block when its field is ``FLD_UW`` or ``FLD_PILOT``. It ends the block when it
is a unique-word symbol with ``k = uw_len - 1`` or a pilot with pilot index 31.
The block length ``len`` is ``uw_len`` or 32.

Each known symbol is removed with adds only. With ``y`` the on-time point
(``i_pts[2j]`` in the gateway, ``i_pts[j]`` in the telemetry build) the unit
forms ``u = y.re + y.im`` and ``v = y.im - y.re``, which is ``y (1 - j)``. A
pilot with index ``i`` in its block gives ``(u, v)`` times ``(-j)^q_i``, that
is ``(u, v)``, ``(v, -u)``, ``(-u, -v)`` or ``(-v, u)`` for ``q_i`` = 0 to 3,
with the quarter turns ``q_i`` of the frame format's pilot sequence. A
unique-word symbol gives ``z = (v, -u)`` when ``k`` is odd and ``(u, v)`` when
``k`` is even, negated when ``uw[k]`` is 1.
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
of 32 entries indexed by ``g mod 32``. A pilot reference of a frame without
interpolation (Line of each symbol) is formed and chained as any other, but it
takes no number and is not written.

A reference whose sum lies inside the level floor on both rails,
``|S.re| < 32 len`` and ``|S.im| < 32 len`` (``REF_FLOOR_LOG2`` = 5 in ``rdm_carrier_ref``), has no
usable phase, for example when the signal is absent with valid words still
arriving. It is rejected. It is
treated as not linked, and so is the next reference, so it enters no step,
slope, unique-word chain, loop estimate or slip check (a rejected unique-word
reference empties the slope filter). Its entry is still written, with the
vectoring angle taken as ``z`` = 0 (so the anchor is the applied phase of its
centre) and the unity gain ``G_1``, so the symbols that chose it keep a
defined line. It changes neither status value
and counts no saturation. ``o_evt.zero_ref`` pulses once for it, in the clock
after its table write, and the count reaches ``CNT_CARRIER_ZERO_REF``.

Vectoring CORDIC
~~~~~~~~~~~~~~~~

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

Applied phase
~~~~~~~~~~~~~

Every word carries the derotator frequency that was applied to its samples,
so the section removes the phase that this frequency explains before it draws
a line, and puts it back per symbol. A step of the loop frequency then moves
the applied phase and not the line. Word ``n`` (counted from reset) carries
``F_n`` on ``i_freq`` (signed, ``2^-32`` cycle per sample). With ``h`` the top
18 bits of ``i_step`` (the timing loop's half-symbol step, samples per
half-symbol in 2.16 format), its applied frequency per half-symbol is

``f_n = (F_hi h + ((F_lo h) >> 16)) mod 2^32``

where ``F_hi`` is bits 31 to 16 of ``F_n`` read as signed and ``F_lo`` bits 15
to 0. All applied values are in ``2^-32`` cycle and wrap modulo ``2^32``. The
applied phase at the first half-symbol of word ``n`` is
``A_n = (16 f_0 + ... + 16 f_{n-1}) mod 2^32``, and at half-symbol ``i`` of the
word (``i = 2j`` for the on-time point of symbol ``j``, ``2j + 1`` for its
mid-symbol point) it is ``(A_n + i f_n) mod 2^32``. A block that ends in lane
``j_e`` of word ``n`` has the applied phase ``A_c = (A_n + (2 j_e + 1 - len)
f_n) mod 2^32`` at its centre, which takes the frequency of the ending word for
the whole block. When ``i_step`` is 0 every applied value is 0 and the rules
below reduce to a plain interpolation of the measured phases.

Phase format and unwrapping
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A phase is 16 bits in units of ``2^-16`` cycle. The anchor of reference ``g``
is the measured phase with the applied phase of its centre added,

``phi_g = (((z + floor(A_c / 2^14) + 2) mod 2^18) >> 2)``

with ``z`` the 18-bit vectoring angle. The status phase is ``phi_g`` read as
signed. The base frequency ``b_g`` of reference ``g`` is ``f_n`` of the word
that ended reference ``g - 1`` (0 for the first reference after reset). With
``L_g`` the distance from reference ``g - 1`` in half-symbols, the step is

``d_g = (phi_g - phi_{g-1} - floor(((b_g L_g) mod 2^32) / 2^16)) mod 2^16``

read as signed, so it lies in ``[-2^15, 2^15)``. It is the phase change that
the applied frequency does not explain. This is the wrap rule, and linear
interpolation is correct while that change is under half a cycle.

The unit also keeps ``U``, the sum of the steps since the last unique word, in
22-bit signed arithmetic (at most 64 steps, so it cannot overflow). A
unique-word reference is chained to the previous unique word when it and every
reference between the two are linked and its frame is in step. ``D_uw = U +
d_g`` is then the unwrapped phase change between the two unique words, which
are exactly one frame length apart. ``U`` restarts at zero after every unique-word reference and at an
unlinked reference.

Reciprocal
~~~~~~~~~~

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
~~~~~~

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

Both measure the frequency left over by the applied one. The lines use the
full slopes ``s'_g = (s_g + b_g) mod 2^32`` and ``w'_g = (w_g + b_g) mod 2^32``,
read as signed, and the loop takes ``s_g`` itself.

A single unique-word slope carries the phase noise of two short blocks and is
extrapolated over a whole frame, so the unit filters it across frames. With
``f`` the filtered slope of the previous unique word, read as unsigned for the
product, and ``phi_u`` the anchor of the previous unique-word reference, a
unique-word reference whose ``w_g`` is valid forms the deviation of its anchor
from the one that the filter predicts,

``E_g = (phi_g - phi_u - floor(((f L_uw) mod 2^32) / 2^16)) mod 2^16`` read as
signed,

with ``L_uw`` the distance between the two unique words, then its slope
``v_g`` (16-bit ``E_g`` over ``L_uw``, as above) and

``f_g = (f + (v_g >>> 3)) mod 2^32`` read as signed.

When the filter is empty, ``f_g = w'_g``. Either way ``f_g`` then replaces
``f``. A unique-word reference whose ``w_g`` is not valid empties the filter,
and so does reset. Pilot references leave it unchanged. A step of the carrier
frequency settles in the unique-word slope with a time constant of about 8
frames.

The anchors already hold the derotator phase, so ``E_g`` compares the carrier
phase at the two unique words and no step of the loop frequency between them
enters it. ``E_g`` is unambiguous while the filter is within half a cycle per
``L_uw`` of the carrier. ``w_g`` is formed against the base frequency ``b_g``
instead, and it aliases when the loop frequency was more than half a cycle per
frame away from the carrier at the previous unique word. That is why it only
loads an empty or restarting filter. For a frame without pilots the slip
check of the unique word (Cycle slips) reduces to the same comparison,
``e_g = E_g`` to within one LSB of rounding.

The filter restarts, that is ``f_g = w'_g`` as for an empty filter, at the
unique-word reference of a frame with interpolation when the previous
unique-word reference belonged to a frame without it (the first unique-word
reference after reset counts as following such a frame). The slopes taken in
the pull-in stage may have wrapped while the loop frequency was still far from
the carrier, and a filter that carried them into the tracking stage would need
many frames to forget them. The frame of a unique-word reference is the one
that its own ``sof`` starts, with the interpolation choice latched there (Line
of each symbol). Slips change these rules (Cycle slips). Only chained unique words enter the filter, so the unique words of
frames that the synchronizer started at false search peaks before lock never
reach it, while a frame dropped in lock for its header keeps the chain and the
filter state.

Each table entry holds the anchor ``phi_g`` and ``c_g``, a backward slope and a
forward slope, each with a valid bit, and a gain. The backward slope of a pilot
reference is ``s'_g`` and of a unique-word reference ``f_g``, valid when
``w_g`` is valid. The forward slope
of entry ``g - 1`` is ``s'_g``, written when reference ``g`` is formed. Writing
entry ``g`` clears its forward valid bit. The valid bits reset to 0.

Cycle slips
~~~~~~~~~~~

A step of the carrier phase between two references is absorbed by the second
one, because every reference anchors its own line. The symbols between them
are then derotated along a line that does not follow the step, and at the next
reference the step has disappeared from the phase that the tracking section
sees. The section therefore checks every reference ``g`` against the step that
the filtered unique-word slope predicts,

``e_g = (d_g - floor((((f - b_g) L_g) mod 2^32) / 2^16)) mod 2^16`` read as
signed,

with ``f`` the filtered slope before reference ``g`` and ``d_g``, ``b_g`` and
``L_g`` as in the unwrapping. The check is made when ``g`` is linked, the
filter is not empty, the last unique-word reference before ``g`` belongs to a
frame with interpolation, ``i_slip_en`` and ``ff_enable`` are 1 and the
frequency loop is in its tracking stage (``i_interp_en`` is 1). These and
``f`` are sampled 23 clocks after the word that ends the block is on the
inputs, and ``i_slip_limit`` 26 clocks after it. In the pull-in stage the
residual frequency can exceed the wrap rule, so no check is made there, and
the check waits until the filter has restarted in the tracking stage (Slopes),
so the unique word of the first frame with interpolation is not checked.

Reference ``g`` is a slip when ``|e_g| > i_slip_limit``. Then

- ``o_slip`` pulses in the clock of its table write (``REF_LAT`` after the
  word that ends the block),
- ``o_adv_valid`` stays low for it, so the loop takes no estimate across the
  step,
- a unique-word reference that is a slip, or that follows a slip at a pilot
  reference since the last unique word with no unlinked reference after that
  slip, leaves the slope filter unchanged, and its backward slope is the
  filter before it (valid when the filter was not empty), unless the filter
  restarts at it as above or the previous unique-word reference was such a
  reference too, in which case the filter restarts with ``w'_g`` (when
  ``w_g`` is valid, and is emptied otherwise), because two in a row point at
  the filter and not at the channel, and
- the frame that holds the symbols between reference ``g - 1`` and ``g`` is
  closed: its ``eof`` symbol leaves the section with ``aborted`` set.

The frame to close is identified by its ``frame_id`` tag. For a pilot
reference it is the frame of the symbol that ends the block. For a unique-word
reference it is the frame of the symbol just before the ``sof`` of that unique
word's frame (the last symbol of the previous word when the ``sof`` is in lane
0). A pending close for an id is dropped when a word holding a ``sof`` with the
same id enters the delay line, 2 clocks after its inputs, so a frame that never
shows an ``eof`` does not close a later frame. This needs fewer than 16 frames
inside the section at once, which holds because a frame is at least 113
symbols long. The ``eof`` always leaves after the check, because it waits
``DELAY_WORDS`` words in the line and lies at most 9 words before the end of the
next unique word.

Line of each symbol
~~~~~~~~~~~~~~~~~~~

Every symbol is given a line, which is an entry ``e`` and a choice of slope.
With ``b`` the number of numbered references ended before the symbol (within
its word the ending symbol itself does not count):

.. list-table::
   :header-rows: 1

   * - field
     - entry
     - slope
   * - ``FLD_UW``, and ``FLD_PILOT`` of a frame with interpolation
     - ``b`` (the reference its block forms)
     - backward
   * - ``FLD_HDR``
     - ``b - 1`` (the frame's unique word)
     - backward
   * - ``FLD_DATA``, ``FLD_DROP``, ``FLD_PILOT`` with ``pilot_en``, frame
       without interpolation
     - the frame's unique word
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

The first matching row applies. A frame is without interpolation when
``i_interp_en`` was 0 in the clock in which the word holding its ``sof`` symbol
was accepted (symbols of that word before the ``sof`` belong to the frame
before). So data between two references is interpolated between them while
the loop is in its tracking stage, and data of a frame without pilots, or of
any frame during pull-in, is extrapolated from its unique word with the
filtered unique-word slope. Pilot references are still formed and chained in a
frame without interpolation, so they give loop estimates, but they take no
number and no table entry (Reference blocks), because every symbol of that
frame reads its unique word and a frame holds up to 63 pilot blocks. Header and reference symbols follow the line
that ends at their own reference. When the chosen slope is not valid, the
applied frequency ``f_n`` of the symbol's own word is used as the slope, so the
remainder is taken as zero and the derotated phase holds at the anchor while
the derotator frequency stays constant. A slope of zero would instead hold the
carrier phase itself and turn the points by the whole applied frequency, which
after a dropout with a carrier offset of 0.5% of the symbol rate spoils the
first frame. The ``ref_miss`` event is set on an
output word that holds a ``FLD_DATA`` symbol for which this happened. It
happens on the first frame without pilots after reset, after a ``FLD_NONE``
gap or after a frame start out of step, and on a segment whose right-hand
reference never came because the frame after it was not tagged.

Interpolation
~~~~~~~~~~~~~

For symbol position ``a`` (symbol ``j`` of word ``n``) the offset from the
anchor is ``t = (2 a - c_e) mod 2^16`` read as 16-bit signed, in half-symbols.
With ``A_s = (A_n + 2 j f_n) mod 2^32`` the applied phase of its on-time point,
the on-time phase and the mid-symbol phase are

``P = (sigma t + 2^15 - A_s) mod 2^32``

``theta = (phi_e + (P >> 16)) mod 2^16``

``theta_mid = (phi_e + (((P + sigma - f_n) mod 2^32) >> 16)) mod 2^16``

which rounds the line less the applied phase half up to 16 bits.

A ``FLD_NONE`` symbol uses ``theta``, ``theta_mid`` and the gain of the last
symbol before it that was not ``FLD_NONE`` (across words). After reset these
are 0, 0 and the unity gain. When ``ff_enable`` is 0 the phases are 0 and the
gain is the unity gain for every symbol, and the held values are still updated
as above.

Amplitude normalization
~~~~~~~~~~~~~~~~~~~~~~~

The gain ``G`` is unsigned 16-bit in 4.12 format. It multiplies the point before
the rotation CORDIC, so it includes ``1/K``. The unity gain is
``G_1 = round(2^12 / K) = 2487``.

For every reference the unit forms, with the reciprocal ``r2``, ``n`` of ``M``:

#. ``q = (len 23170) >> 6``, which is ``len sqrt(2) 2^8`` truncated
#. ``w = (q r2) >> 14``
#. ``p = amp_target w``
#. ``G = p >> (n - 3)``, or ``p << (3 - n)`` when ``n < 3``

``G`` above 65535 gives 65535 and counts one saturation in ``rot_sat`` in the
clock of the table write, for a reference that is written. A rejected reference takes ``G_1`` whatever its ``M``. The vectoring gain ``K`` in ``M``
cancels the gain of the rotation CORDIC, so a point leaves with
``|y| amp_target / (2 A)``, where ``A = |S| / (sqrt(2) len)`` is the mean
amplitude of the known symbols. ``amp_target`` is therefore the wanted symbol
magnitude in units of half an output LSB. The reset value 8,192 gives a
magnitude of 4,096, the unit constellation amplitude of the demapper, and
the largest value gives the largest magnitude that the 16-bit rails hold. A symbol uses the gain of its entry when ``amp_enable`` is
1 and ``G_1`` otherwise. ``amp_enable`` and ``ff_enable`` are sampled when the
word reads the table. ``amp_target`` is sampled 22 clocks after the word that
ends the block is on the inputs, when the reference angle leaves the CORDIC.

In the gateway build the equalizer sets the level, and software runs with
``amp_enable`` 0 (equalizer chapter, Register settings). Under intersymbol
interference the unique word and the pilot blocks measure different
amplitudes, so the gain would step at every reference block and the equalizer
would have to adapt again after each step.

The status amplitude is ``A`` in point units. With ``r2``, ``n`` the reciprocal
of ``len`` and ``m``, ``n`` of ``M``: ``a1 = (m r2) >> 14``,
``a2 = (a1 28141) >> 16`` (28141 is ``2^16 / (K sqrt(2))``), then ``A = a2``
shifted left by ``n_M - 16 - n_len`` (right when negative), clamped at 65535.
The status phase and amplitude reset to 0. The phase changes in the clock after
a reference reaches the table, and the amplitude 7 clocks later, when its gain
is written.

Rotation and output rounding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
   ``z += atan_i``. Both updates use the values before the iteration.
#. Output: ``(x + 2) >>> 2`` and ``(y + 2) >>> 2``, saturated to 16-bit signed.

A rail counts once in ``rot_sat`` when it saturated in step 1 or in step 5.
``o_evt.rot_sat`` is the number of such rails in the word that is on the
outputs in that clock, plus one when a gain saturated in the clock before.
``o_evt.ref_miss`` is set with the output word it concerns, and
``o_evt.zero_ref`` as given under Reference blocks. ``o_evt`` is 0 in clocks
without any of them.

Corner cases
~~~~~~~~~~~~

A word can hold the end of one block, a data symbol and the start of the next
unique word. The lines above still take at most two table entries per word. A
word never holds two block ends, because a block has at least 16 symbols. The
table holds 32 references and at most 20 are in use at once (one per 64 symbols
at the densest pilot spacing over 160 words, plus the pipeline). A frame
without interpolation uses only its unique word's entry, which stays in place
because its pilot references take no entry. Tags are not
checked for consistency. A block that is cut short by a ``FLD_NONE`` gap and
later completed is not detected. Reset clears the word counter, so no word of
the delay line leaves after a reset until ``DELAY_WORDS`` new words have
arrived, and inputs are ignored while ``i_rst_n`` is low. Reset also clears
the pending frame closes of the slip check and the two flags that the filter
restart rules keep.

The applied phase treats the derotator frequency as constant over each word
and over each reference block (the frequency of its ending word). A frequency
step inside a reference block, or a Doppler ramp, leaves a small error of the
block's anchor, which the next references absorb. The step on ``i_step``
travels with each word through the synchronizer's output delay, so after a
rate change every word that was formed at the old rate, in the synchronizer or
in the unit's own line, keeps the applied phase of the old step.

Dropout
-------

A dropout reaches the unit in three ways: ``i_dropout`` from the dropout
watchdog, the flush words that the compactor pushes through the chain (zero
points tagged ``FLD_NONE`` after the cut), and ``i_lock_loss`` when the frame
synchronizer was in frame lock. ``i_lock_loss`` then comes with the first word
received after the cut (``i_cut_mark``), so the frames received whole before
the gap, which are still in the synchronizer's output delay at the cut, reach
the unit before it. They are not marked for the recheck and keep the
tracking stage's pilot interpolation. The first frame after the gap is found by a
search, so it is not in step. Each loop keeps the state that still describes
the channel after the gap and drops the state that would join measurements
from both sides of it.

.. list-table::
   :header-rows: 1

   * - loop
     - kept
     - dropped or reset
   * - frequency-locked loop
     - ``F``, held while ``i_dropout.active`` is set, the settle count, and
       ``confirmed``, which the first pull-in estimate taken after
       ``i_lock_loss`` rechecks
     - the open pull-in run (discarded on ``start`` or ``active``), every
       update while ``active`` is set, the tracking stage, which
       ``i_lock_loss`` ends with its counts, leave set and armed switch, and
       the held estimate
   * - feedforward reference chain
     - the table entries, the applied phase, the positions and the words
       in the delay line
     - the link to the references before the gap, because the flush symbols
       make the first reference after it unlinked, so it gives no step, step
       slope, loop estimate or slip check, and the step sum ``U`` and the
       unique-word chain restart
   * - unique-word slope filter
     - nothing in the usual case
     - the filter, which the first unique word after the gap empties
       because its frame is not in step, so its ``w_g`` is not valid
   * - tracking section
     - the frequency ``f``
     - the phase, which holds while ``active`` is set and is replaced by
       the first unique word after the gap, and the anchor, which
       ``start`` clears so that this replacement counts no slip and the
       decision-directed updates wait for it

``F`` is kept because the carrier frequency moves little over a gap, so the
pull-in stage starts near the answer. Estimates far from it are held until two
agree (Held estimates), so a fade that follows the loss of lock does not move
``F``. The first pull-in estimate taken after the gap rechecks it, and a
carrier that moved by twice ``interp_limit`` or more withdraws ``confirmed``
(Frames before a confirmed frequency). Its estimates still have to confirm
the residual before pilot interpolation returns, because no reference after
the gap can be compared with one before it. The frames after the gap are
therefore extrapolated from their unique words. The first one has an empty
slope filter, so its symbols take the applied frequency as slope (Line of each
symbol) and follow the derotator. The second one loads the filter from the
slope between the two unique words. The filter restarts at the first frame
with interpolation, as after reset.

When a slip was found at a pilot reference after the last unique word before
the gap, it is still pending when the first unique word after the gap arrives.
That unique word then leaves the filter as it was and takes the filtered slope from before the
gap as its backward slope (Cycle slips), which follows the carrier as long as
its frequency did not change during the gap.

The flush separates the two sides with at least one ``FLD_NONE`` symbol
unless the input returns in the clock after ``start`` and the next frame
starts exactly at the cut. The first reference after the gap is then linked
to the last one before it. It is still not chained, because its frame is not
in step, and the loop is in pull-in, where tracking estimates do not change
``F``, so only the last data symbols of the trimmed frame take its step.

The tracking section keeps ``f`` because it is the residual frequency that
the feedforward section leaves, which a short gap does not change while the
frames on both sides are interpolated. The frames extrapolated after a gap
can leave a different residual, which the loop then pulls in at its own
bandwidth.

The feedforward section passes every word once and in order. The unit numbers
its input and output words modulo 512, more than the section can hold, keeps
the numbers of up to four marked input words and sets ``o_ff_loss_mark`` with
the output word of the same number. A lock period gives at most a timing mark
and a frame mark unless timing lock falls and returns within it, and two
periods are separated by a new acquisition (the unique word, the header and
its decode), about 90 words, while the section holds about 175 words. Four
entries therefore hold the marks of two periods. A mark that finds the queue
full replaces the newest entry, so with a timing lock that flickers within a
few windows the equalizer restarts at a later marked word and never misses
the restart. The loud mark of every word is kept in a 256-bit register
indexed by the low 8 bits of the same numbers and given on
``o_ff_level_mark`` with the output word, which is exact because the section
never holds 256 words (also checked by an assertion).

Verification
------------

The unit testbench (``dv/unit/carrier``) holds two benches under one top,
selected by the run. Expected values come from models written from this
chapter.

The feedforward bench runs both builds of ``rdm_carrier_ff`` side by side on
the same tagged words. It builds frames from the frame format with a carrier
phase offset, a residual frequency offset and Gaussian noise, and feeds them
with random or no gaps between valid words. Two models check every output
point: a bit-exact model of the arithmetic above, which must match exactly,
and a double-precision model of the same rules without the fixed-point
rounding, which must agree within 6 + 0.002 of the magnitude in LSBs. The
bench also checks the output clock of every word against
``t(n + DELAY_WORDS) + OUT_LAT``, the tags and beats (with the ``aborted``
tag that each slip of the bit-exact model puts on a frame end), the
``ref_miss``, saturation and slip counts and the final status. The slip check
is off (``i_slip_en`` low) except in the slip runs. It measures the phase error of the
data symbols of the last segment of chosen frames against the transmitted
symbols, with limits of four standard deviations of the segment mean predicted
from the noise, the shortest reference block and the segment length (doubled
for extrapolation). ``i_interp_en`` is held at 1 and ``i_step`` at 0 unless a
run says otherwise.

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
   * - ``uw_line_p32``
     - unique word 32, N 2,048, P 32, ``i_interp_en`` low, 63 pilot blocks per
       frame, more than the table holds
   * - ``remainder``
     - unique word 32, N 700, P 128, carrier 1.23e-2 of the symbol rate
       removed by a derotator frequency on ``i_freq`` with ``i_step`` for
       ``sps`` 3.3, and four steps of 0.7e-3 to 3e-3 of the symbol rate
       between references
   * - ``uw_line``
     - unique word 32, N 1,100, P 128, ``i_interp_en`` low, so data and pilots
       follow the unique-word line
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
   * - ``interp_switch``
     - ``i_interp_en`` changed in mid-frame and frames from both banks, so
       each frame must keep the value latched at its ``sof``
   * - ``slip``
     - unique word 32, N 700, P 128, a quarter turn of the carrier between two
       pilot blocks of frame 2, slip check on with ``i_slip_limit`` 4,096
   * - ``slip_no_pilots``
     - unique word 32, N 1,500, no pilots, an eighth of a turn back in the
       data of frame 2, found at the unique word of frame 3
   * - ``slip_restart``
     - unique word 32, N 1,500, no pilots, a carrier frequency step of 1e-4
       of the symbol rate in frame 2, so the unique words of frames 3 and 4
       are slips and the filter restarts at the second, exactly 2 slips
   * - ``slip_steps``
     - ``slip_no_pilots`` with the carrier at 1.23e-2 of the symbol rate
       removed by a derotator that steps by up to 3e-3 of the symbol rate
       between unique words, exactly 1 slip
   * - ``zero_ref``
     - as ``pilots`` with the second pilot block of frame 1 received as exact
       zeros, one rejected reference
   * - ``ref_axis``
     - unique word 32, N 700, P 128, a carrier phase of a quarter turn with no
       frequency offset and no noise, so every reference lies on the imaginary
       axis, checked against the bit-exact model only
   * - ``wrapper``
     - both builds of ``rdm_carrier``, 70% valid words, the loop's enable per
       frame 0, 0, 1, 1, 0, 0, 1, 1 (pull-in with the first frame not in step,
       tracking confirmed by a pilot reference of frame 1, a ``clear`` in
       mid-frame 3, frame 4 too soon after it to open a run, pull-in and
       tracking again)
   * - ``wrapper_full``
     - as ``wrapper`` with a word every clock
   * - ``wrapper_reset``
     - a reset of both wrappers in the tracking stage with words on the
       inputs, then a word in the first clock after it

The loop bench closes the frequency loop around the telemetry build of
``rdm_carrier_ff`` and ``rdm_carrier_fll``, wired as in ``rdm_carrier``. It
applies ``o_fll_freq`` to its channel 40 clocks late, at ``sps`` 3.3 (the
frequency per symbol is ``3.3 F 2^-32``), and a word reaches the feedforward
section 100 words after that, as the frame synchronizer's output delay holds
it. It puts the applied frequency on ``i_freq``. ``i_lock_loss`` is low except for one clock in the
``fll_lock_loss`` and ``fll_fade`` runs.
A model of the stage rule, the waiting switch, the fine updates, the held
estimates and the recheck follows the loop, and every clock the enable on the loop's output, ``fll_stat.interp_en``,
``fll_stat.tracking``, ``stage_change``, ``o_confirmed`` and ``o_recheck``
must equal it. A bit-exact model of the pull-in estimator from this chapter
checks every estimate and the clock in which it appears (26 clocks after the
word that closes its run). The bench checks every update of ``F`` against the
step rule and its clock (2 clocks after the estimate or the reference's
``o_adv_valid``), that ``F``
holds while ``hold`` or ``i_dropout.active`` is set, that ``clear`` and
``enable`` low return it to zero and pull-in, every rescale against
``sat_32(F 2^shift)``, and the ``freq_sat`` and ``est_sat`` events. At every
switch to tracking outside ``track_only`` the word on the inputs must carry
an ``F`` within ``M`` of the ``F`` of the switch (Stage switch). It measures the true residual frequency over the data symbols of the tracking
stage, from a settle frame and at least 3,000 symbols after the switch. The
runs use ``pull_shift`` 5 and ``track_shift`` 8, ``interp_limit`` 512, 12 dB,
unique word 64, N 1,200 and P 256 unless stated.

.. list-table::
   :header-rows: 1

   * - run
     - case
     - tracking stage from symbol
     - residual mean, rms (symbol rate)
     - limit mean, rms
   * - ``fll_pull_pos``
     - +2% of the symbol rate, headers decoded from frame 1
     - 10,512
     - -3.8e-7, 2.7e-6
     - 2e-5, 4e-5
   * - ``fll_pull_neg``
     - -2%, 70% valid words
     - 10,216
     - 1.2e-7, 2.3e-6
     - 2e-5, 4e-5
   * - ``fll_pull_6db``
     - +1%, 6 dB, N 2,000, P 1,024
     - 12,408
     - 2.7e-7, 2.2e-6
     - 4e-5, 8e-5
   * - ``fll_uw_only``
     - +1.2%, headers never decoded, unique word 32, N 900, P 128,
       ``interp_limit`` 4,369
     - 5,728
     - 2.2e-7, 2.1e-6
     - 4e-5, 8e-5
   * - ``fll_dropout``
     - -1.5%, ``i_dropout.active`` over the second half of frame 2 and the
       next unique word
     - 12,000
     - 1.5e-6, 2.1e-6
     - 2e-5, 4e-5
   * - ``fll_rescale``
     - +1.8%, rescale by 2^-1 in frame 3
     - 15,360 (first)
     - -3.3e-7, 2.4e-6
     - 2e-5, 4e-5
   * - ``fll_controls``
     - +1.6%, ``hold`` over frames 2 and 3, ``clear`` in the tracking stage
       (frame 12), ``enable`` low in frame 24, three switches to tracking
     - 12,000 (first)
     - -3.5e-7, 2.3e-6
     - 2e-5, 4e-5
   * - ``fll_leave``
     - +1.2%, a carrier jump of +0.5% in frame 10 of the tracking stage, back
       to pull-in at the end of the first set of 64 estimates and to tracking
       again (three switches), 84 frames
     - 9,408 (first)
     - 1.1e-6, 2.4e-6
     - 2e-5, 4e-5
   * - ``fll_lock_loss``
     - -0.8%, ``i_lock_loss`` in frame 9 of the tracking stage, back to
       pull-in and to tracking again (three switches)
     - 9,408 (first)
     - 1.5e-7, 2.1e-6
     - 2e-5, 4e-5
   * - ``fll_lock_loss_jump``
     - as ``fll_lock_loss`` with a carrier jump of +1.2% at the loss of lock,
       so the recheck fails, back to pull-in and to tracking again, 26 frames
     - 9,408 (first)
     - 2.3e-7, 2.0e-6
     - 2e-5, 4e-5
   * - ``fll_lock_loss_hold``
     - as ``fll_lock_loss`` with ``hold`` set from frame 7 on, so the loop
       stays in pull-in after the loss of lock and the recheck must pass
       (two switches), 14 frames
     - 9,408 (first)
     - not measured
     - none
   * - ``fll_noise_1db``
     - +2e-5, 1 dB, unique word 16, N 2,048, no pilots, 120 frames, the loop
       must never leave tracking (one switch), residual from frame 16
     - 4,568
     - -9.1e-8, 2.9e-6
     - 2e-5, 4e-5
   * - ``fll_track_only``
     - +6e-5, ``track_only`` set from reset
     - 8
     - 4.3e-7, 1.7e-6
     - 2e-5, 4e-5
   * - ``fll_reset``
     - -1.7%, a reset in the tracking stage (frame 9) with words on the inputs,
       then a word in the first clock after it, and a new pull-in, 28 frames,
       residual from frame 22
     - 10,512 (before the reset)
     - 7.0e-7, 2.3e-6
     - 2e-5, 4e-5
   * - ``fll_saturate``
     - open loop at +2% with ``pull_shift`` 0 and no pilots, ``F`` runs into
       its clamp, then a rescale by 2^7 of the clamped value
     - none
     - ``freq_sat`` seen, ``est_sat`` never
     -
   * - ``fll_pilots_p32``
     - +1%, unique word 32, N 2,048, P 32, ``interp_limit`` 8,192, with the
       synchronizer's delay of 100 words
     - 10,040
     - -1.4e-7, 2.1e-6
     - 2e-5, 4e-5
   * - ``fll_uw_only_sync``
     - as ``fll_uw_only`` with the synchronizer's delay of 100 words and
       ``interp_limit`` 2,730
     - 6,008
     - -1.4e-7, 2.0e-6
     - 4e-5, 8e-5
   * - ``fll_short_uw16``
     - +1%, unique word 16, 2 data symbols, no pilots, the synchronizer's
       delay, 300 frames, residual from frame 200, bound 19,420
     - 5,496
     - -1.7e-7, 3.0e-6
     - 2e-5, 4e-5
   * - ``fll_short_uw64``
     - -1%, unique word 64, 2 data symbols, no pilots, the synchronizer's
       delay, 200 frames, bound 19,900
     - 5,808
     - -6.5e-8, 1.5e-6
     - 2e-5, 4e-5
   * - ``fll_short_p32``
     - +2%, unique word 16, N 64, P 32 (one pilot block), the synchronizer's
       delay, 150 frames, bound 20,360
     - 7,520
     - -2.2e-7, 3.0e-6
     - 2e-5, 4e-5
   * - ``fll_fade_noise``
     - +0.1%, unique word 16, N 64, no pilots, ``i_lock_loss`` 168 symbols into
       frame 80 of the tracking stage, from that frame 20 frames at the arithmetic floor (noise of 2
       LSB) and 500 frames of noise at the signal level without a decoded
       header, then the signal again, 680 frames, residual from frame 620
     - 3,648 (first)
     - 7.6e-8, 2.9e-6
     - 2e-5, 4e-5
   * - ``fll_fade_noise_jump``
     - as ``fll_fade_noise`` with a carrier jump of +1.2% when the signal
       returns (frame 600), 760 frames, residual from frame 700
     - 3,648 (first)
     - -2.4e-7, 3.1e-6
     - 2e-5, 4e-5
   * - ``fll_pull_6db_uw32``
     - +1%, 6 dB, unique word 32, N 2,048, P 1,024, ``interp_limit``
       606, ``sps`` 2.4, the synchronizer's delay, 16 frames, bound 12,000
     - 12,592 (fails its bound)
     - not measured
     - 4e-5, 8e-5
   * - ``fll_pull_6db_uw32_neg``
     - as ``fll_pull_6db_uw32`` at -1%
     - 11,536
     - 3.3e-6, 4.1e-6
     - 4e-5, 8e-5
   * - ``fll_pull_6db_uw32_s245``
     - as ``fll_pull_6db_uw32`` at ``sps`` 2.45
     - 11,536
     - -5.5e-6, 6.9e-6
     - 4e-5, 8e-5
   * - ``fll_pull_6db_uw32_s275``
     - as ``fll_pull_6db_uw32`` at ``sps`` 2.75
     - 11,304
     - 6.9e-6, 1.0e-5
     - 4e-5, 8e-5
   * - ``fll_pull_6db_uw32_s275_neg``
     - as ``fll_pull_6db_uw32`` at -1% and ``sps`` 2.75
     - 8,040
     - 2.4e-6, 4.7e-6
     - 4e-5, 8e-5
   * - ``fll_pull_6db_uw32_s48``
     - as ``fll_pull_6db_uw32`` at ``sps`` 4.8 (``g`` = 1.2)
     - 10,488
     - -1.3e-6, 1.2e-5
     - 4e-5, 8e-5

In ``fll_pull_6db`` the loop pulls 1% of the symbol rate into the tracking
stage within 11,504 symbols, but this bench has no timing loop and no
symbol-clock offset, so it does not measure the lock target. The
``fll_pull_6db_uw32`` runs use the acquisition frame of that target and fail
when the tracking stage starts more than 12,000 symbols after the first
symbol. Their first frame in step starts at 2,208 symbols, and the top-level
acquisition runs reach theirs after up to 9,900 symbols. The long list repeats
them over 2.4 to 3.2 samples per symbol, both signs and six noise seeds (60
runs). ``fll_pull_6db_uw32_s48`` runs the same frame at 4.8 samples per
symbol, where ``g`` = 1.2 (Updates).

Every run except ``fll_pilots_p32``, ``fll_uw_only_sync`` and the
``fll_short`` runs applies the steering after 40 clocks only, so they check the
rules and not the loop delay of the chip. Their frames of 1,000 to 1,500
symbols lose every other estimate to the settle count, which the chip needs
for its delay and this bench does not, so they reach tracking later than
before the count (6,920 symbols in ``fll_pull_pos`` then).
``fll_pilots_p32`` failed with the gain of 0.2 per update at every spacing.
``fll_uw_only_sync`` failed before the settle count, because a pull-in
estimate of a frame of 157 words partly measured words steered before the
previous update and the pull-in stage overshot. The bench models the settle
count and the dropped estimates from this chapter, and each ``fll_short`` run
fails if the tracking stage starts after its confirmation bound. Every run
counts the recheck results, which must be one pass in ``fll_lock_loss``, ``fll_lock_loss_hold`` and
``fll_fade_noise``, one fail in ``fll_lock_loss_jump`` and
``fll_fade_noise_jump`` and none elsewhere, and a run that ends in the
tracking stage must end with ``confirmed`` set. The two fade runs fail when
``F`` moves by more than one ``interp_limit`` (``interp_limit 2^10 / sps`` in
the units of ``F``, 158,875) from its value at the loss of lock, to the end of
the run in ``fll_fade_noise`` and until the signal returns in
``fll_fade_noise_jump``, or when fewer than 3 estimates were held. ``fll_fade_noise`` holds 8 estimates
and ``F`` moves by at most 23,328, and ``fll_fade_noise_jump`` holds 10 and
``F`` does not move until the signal returns.

The wrapper runs drive two instances of ``rdm_carrier`` with the same
stimulus: the gateway build (16 points per word, ``HAS_EQ`` 1), whose
equalizer path is looped back as the on-time points of ``o_ff_*`` five clocks
late, and the telemetry build (``HAS_EQ`` 0), whose equalizer inputs carry
wrong data every clock. Both feedforward outputs are checked against the
bit-exact model, the loop's enable is checked at every ``sof`` word, the loop
and feedforward status of the two builds must agree, and the gateway's
tracking output and ``o_track_phase`` must equal the telemetry build's exactly
five clocks later. The wrapper runs keep the frequency loop open.

Not covered by these runs: the gain clamp, a block
cut short by a gap, word rates with long idle stretches beyond 50% valid
words, the step clamps of the loop and the saturation of its run
sum (neither can act on legal inputs), and dropout and rescale through the
wrapper. The tracking section has its own chapter and bench.
