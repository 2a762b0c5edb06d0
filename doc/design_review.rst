Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
worked from the requirements and the plan alone. A second reading of the plan
later added the cases R1 to R5, and the rows after them were found while
verifying the design. Each row gives the failing case, its severity,
the fix in the design or the reason for none, and the test or run that covers
it. Where a named run fails today, it is in the known-issues list of the
README.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR1
     - QPSK at 6 dB, 1% carrier offset, pilot spacing 1,024. A lag-1 FLL over
       pilots leaves jitter four times what linear interpolation over 1,056
       symbols tolerates, so the phase line wraps wrongly and headers fail.
     - target missed, frames lost
     - Two-stage FLL (multi-lag over the unique word and header, then
       reference-to-reference tracking). Words carry the applied derotator
       frequency. Header combined with the unique word's phase and frequency.
     - ``carrier/fll_pull_pos``, ``fll_pull_neg`` and ``fll_pull_6db`` (loop
       bench, bit-exact estimator), ``carrier/wrapper``. At the top level
       ``acquire`` (lock points printed in symbols) and ``pullin_pos``,
       ``pullin_neg``. The header combining is in ``sync/`` runs.
   * - DR2
     - 2.4 Gbaud, 200 ppm. With the compensator term in the integrator input
       the loop settles at a static timing error of 1.9% of T.
     - target missed
     - The integrator takes the raw detector average. Only the proportional
       path is compensated.
     - ``loop/ppm200`` (mean timing error at 200 ppm, B_L*T 1e-2 and 1e-3).
   * - DR3
     - 2.4 Gbaud, B_L*T 1e-2. The compensator's own path takes five clocks and
       leaves negative phase margin.
     - loop unstable
     - The inner recursion closes within two clocks with its gain product as a
       signed-digit constant (adds only). The loop analysis sets the damping.
     - ``loop/lock_k25`` (K at plus and minus 25%) and ``loop/bl_20db``.
   * - DR4
     - 200 ppm at 2.4 Gbaud. A running compensator phase wraps or saturates
       within minutes, after which the loop oscillates.
     - loop unstable after long run
     - Sliding-window sum of the last D_T increments, bounded by D_T times the
       largest increment.
     - ``ictl/wsum_bound_1e7`` in CI and ``wsum_bound_1e8`` in ``make test-long``, both with the bound assertion.
   * - DR5
     - Telemetry at sps 4.8. Keeping only the last on-time value across vectors
       loses the error of 60% of the symbols.
     - target missed
     - The detector carries the last on-time and mid-symbol interpolants with
       their parity, and n counts symbols completed in the vector.
     - ``ted/symbols`` at sps 2.4, 3.3 and 4.8 in both builds.
   * - DR6
     - A commit in frame lock switches upstream units when the synchronizer
       sees the frame start, hundreds of symbols into the frame.
     - data corruption
     - In lock the switch is scheduled from the flywheel one frame ahead.
     - ``commit/lead_r4``, ``commit/back_to_back``, ``sync/bank_flip``,
       ``sync/dropout_flip``. At the top level ``ctrl_commit`` (rate commits
       in lock, both builds).
   * - DR7
     - A frame length of 4 mod 8 and a modulation commit loaded per word
       demaps the previous frame's last symbols in the new modulation.
     - data corruption
     - Two configuration banks downstream of the synchronizer, selected per
       symbol by the bank bit in the tags.
     - ``demap/dr7_bank_per_symbol`` (frames of 4 mod 8 data symbols, bank per symbol)
       and the top-level ``dr7`` (QPSK to 8PSK between frames).
   * - DR8
     - Input valid drops in mid-frame. The frame stays open on AXI and is
       later completed from the new signal.
     - hang, data corruption
     - Dropout watchdog, zero-filled completion with the abort flag, stale
       words discarded by frame tag.
     - ``commit/watchdog``, ``sync/`` dropout runs (cut in the unique word,
       header, data and pilots), ``compact/flush_*``, ``obuf/dropout``,
       ``obuf/dropout_marker``, ``loop/dropout_*``. At the top level
       ``ctrl_dropout``.
   * - DR9
     - QPSK at 1 dB in lock. Differential unique words are missed often
       enough to lose frames.
     - target missed, data lost
     - In lock the flywheel defines the frame and the header accepts it. The
       unique word is checked coherently and a miss only counts toward loss of
       lock.
     - ``sync/miss``, ``sync/miss_limit1`` and ``sync/dr9_uw*``. At the top level ``dr9_uw16``, ``dr9_uw32`` and ``dr9_uw64`` (40 frames at 1 dB in lock) and their long versions in ``make test-long``.
   * - DR10
     - At 37.5 Mbaud the wanted signal is a small part of the wideband power,
       so the detector gain spreads by 15.6 times between 6 and 20 dB.
     - target missed
     - In-band gain control at the matched-filter output with counted
       saturations.
     - ``loop/bl_20db`` and ``loop/bl_6db`` at 2.4 Gbaud with one register
       set. At 37.5 Mbaud the top-level ``ctrl_dr10_6db`` and
       ``ctrl_dr10_20db`` in ``make test-long``.
   * - DR11
     - 32APSK without pilots. Holding the unique-word phase for a whole frame
       leaves a 16 degree ramp.
     - data corruption
     - Without pilots the phase is extrapolated with the slope between
       successive unique words.
     - ``carrier/no_pilots`` (phase error, QPSK), ``eq/apsk_phase_ramp``
       and ``eq/cma_dd_apsk_*`` (error sliced after the tracking rotation),
       ``track/`` unique-word replacement runs, top-level ``dr11``.
   * - DR12
     - N 2,047, P 1,024, unique word 64. A delay line of P + 32 lets symbols
       leave before their right-hand reference exists.
     - data corruption
     - Delay line sized to max(P_max + 32, P_max - 1 + 64) + 7 symbols plus the
       reference pipeline.
     - ``carrier/dr12`` (phase error of the last data segment, QPSK) and the
       top-level ``dr12`` (32APSK, MER of the last segment).
   * - R1
     - A dropout while frame E is still in the carrier delay line and frame F
       is being received. E is zero-filled although it arrived whole, and F is
       left open at the output with its reservation held.
     - data loss, hang
     - On dropout, filler words flush the chain, only the frame being received
       is tagged as aborted, and the output drops it if not admitted or
       zero-fills it if admitted.
     - ``obuf/dropout_after_whole``, ``sync/`` dropout runs and the
       top-level ``ctrl_dropout``.
   * - R2
     - The signal fades with valid high and the equalizer adapts on noise,
       then converges two T/2 positions off, shifting every LLR by a symbol
       under good headers.
     - data corruption
     - Adapt only while timing and frame lock hold, reload the centre tap and
       return to CMA on loss, and check the unique word at its tagged position
       after convergence.
     - ``eq/fade_r2``, ``eq/uw_slip``, ``eq/uw_slip_early``,
       ``eq/lock_restart``, and the top-level ``fade``.
   * - R3
     - A timing slip is found at the next unique word, after the damaged frame
       has been admitted and has partly streamed out.
     - data corruption
     - The synchronizer marks the damaged frame's last data symbol as aborted.
       The output buffer closes an admitted frame at full length with the abort
       flag on its last beat and counts it, or drops it if not admitted.
     - ``sync/slip`` for the tag and ``obuf/abort`` for the closing beat.
   * - R4
     - A commit requested shortly before a frame start has already missed the
       switch points of the units upstream of the controller.
     - data corruption
     - A commit in lock targets the first frame start that is at least the
       synchronizer and upstream latencies ahead, possibly several frames
       away, and every unit switches for that one target.
     - ``commit/lead_r4`` (requests 2 strobes inside and 26 and 200 strobes
       outside the lead) and the top-level ``ctrl_commit``.
   * - R5
     - A rate change at an instant inside a vector. A single-step prefix places
       two extra instants and breaks the strobe invariant.
     - data corruption
     - The switching vector uses a two-part prefix, the old step up to the
       switching instant and the new step after it.
     - ``ictl/switch``: H from 1.2 to 1.6 at instant 4 of a vector gives six
       more instants in that vector, and a switch at a vector's first instant.
       ``ictl/switch_edges`` (a vector's last instant, the first instant after
       the wrap, a lane boundary) and the top-level ``ctrl_commit``.
   * - R6
     - A Doppler ramp of 10 kHz/s programmed into ``DEROT_RAMP``. With the ramp
       step in frequency LSBs per vector, one LSB is 483 MHz/s at 5.76 GS/s
       (471 kHz/s even at decimation 32), so every real rate rounds to zero.
     - feature unusable
     - The ramp step and accumulator carry 24 bits below the frequency LSB, and
       the NCO takes the accumulator's whole part. One LSB is 29 Hz/s at
       5.76 GS/s.
     - ``frontend/derot_ramp`` and ``frontend/derot_rescale`` (bit-exact against
       the unit model, saturation by rescales), and the top-level Doppler runs.
   * - R7
     - A commit in lock, frame lock lost before its target frame start, then a
       second commit. The controller kept the first commit's rate switch and
       applied its step at the old target, after the second commit had set
       another step.
     - data corruption
     - A switch not yet applied is dropped when the sequencer lowers its
       request (on a loss of lock or a dropout) and on a dropout, so a
       replaced commit can never switch later.
     - ``ictl/withdraw``, ``ictl/dropout`` and the top-level
       ``ctrl_commit_lost`` of both builds.
   * - R8
     - A frame cut by a dropout is completed with zero beats of count 8, so it
       leaves with up to 7 symbols per zero beat that the frame never had.
     - data corruption
     - Each zero beat carries the count of its place in the frame layout,
       which the output buffers take from the synchronizer's output by frame
       id.
     - ``obuf/stale``, ``obuf/dropout``, ``obuf/dropout_marker``,
       ``obuf/truncate_reset``, and the top-level output buffer model in
       ``ctrl_r1_sweep`` of both builds.
   * - R9
     - A fade of 3,000 clocks with valid high. Both AGCs wind their gain up
       3.9 times on the silent input, the signal returns about 23 dB hot
       in-band and clipped, and the timing integrator is kicked and settles
       over thousands of clocks.
     - target missed (MER after the fade)
     - Both AGCs hold on a vector more than 24 dB below their target (from a
       settled loop and for at most 2^13 clocks, R29), and the timing
       integrator holds while the in-band loop reports a fade. The
       front end's DC and IQ loops hold through a fade too and step down to
       slow tracking shifts after reset (R22). A loss after the fade remains
       outside the front end and is listed in the README.
     - ``frontend/front_agc`` and ``frontend/mfilt_agc`` (gain held through a
       fade, fade reported, no fade 10 dB down) and the top-level ``fade``.
       No test checks the integrator hold on its own.
   * - R10
     - QPSK at 1 dB in lock with a 16-symbol unique word. Almost half of the
       pull-in estimates exceed twice the limit, so four in a row send the FLL
       back to pull-in every few tens of frames. Its pull-in steps then move
       the derotator by about half a cycle per frame, and frames extrapolated
       in pull-in are delivered with wrong data.
     - data corruption, frames lost
     - The FLL leaves tracking only on loss of frame lock, or when the mean of
       64 clipped pull-in estimates exceeds twice the limit. The false-leave
       probability of a set at 1 dB is given in the carrier chapter (about
       1e-11 with a 16-symbol unique word).
     - ``carrier/fll_noise_1db`` (120 frames at 1 dB, no leave),
       ``carrier/fll_leave``, ``carrier/fll_lock_loss``. At the top level the
       ``dr9_uw*`` runs and their long versions.
   * - R11
     - Frames without pilots while the derotator frequency steps by more than
       half a cycle per frame between two unique words. The unique-word slope
       formed against the loop frequency aliases, the slope filter takes the
       alias, and the next unique words show false slips or none where the
       data is wrong.
     - data corruption
     - The slope filter follows the deviation of the unique-word anchors
       (which include the applied phase) from its own prediction, so no loop
       step enters it. The base-frequency slope only loads an empty or
       restarting filter.
     - ``carrier/slip_steps`` (exactly one slip with derotator steps of up to
       3e-3 of the symbol rate), ``carrier/remainder``.
   * - R12
     - The signal is absent with valid words arriving, so a reference block
       sums to zero. Its angle is meaningless, yet it anchored a line, linked
       to its neighbours and fed the FLL.
     - data corruption
     - A reference of zero magnitude is rejected: it and the next reference
       are unlinked, its gain is the unity gain, and it is counted in
       ``CNT_CARRIER_ZERO_REF``.
     - ``carrier/zero_ref``.
   * - R13
     - Two slips in a row at unique words because the slope filter, not the
       channel, is wrong (a step of the carrier frequency). Without a restart
       every later unique word is a slip and every frame is aborted.
     - frames lost
     - The filter restarts from the measured slope at the second slip in a
       row.
     - ``carrier/slip_restart`` (exactly two slips, later frames measured).
   * - R14
     - Pilot spacing 32 or 64 during pull-in. Every symbol of a frame without
       interpolation reads the frame's unique-word entry, but its 63 or 31
       pilot references took table entries, so the 32-entry table reused that
       entry while the frame was still in the delay line.
     - data corruption
     - Pilot references of a frame without interpolation take no number and
       no table entry. They still chain and feed the FLL.
     - ``carrier/uw_line_p32``.
   * - R15
     - ``EQ_CTRL.dd_shift`` 7 or 8 in ``EQ_AUTO`` with the feedforward
       amplitude normalization on. Frames around the dropout of R1 leave with
       bit errors.
     - data corruption
     - ``CARRIER_CTRL.amp_enable`` resets to 0 in the gateway, and the range of
       ``dd_shift`` is 5 to 15, bounded by the stability of the delayed-LMS
       loop (equalizer chapter).
     - ``ctrl_dropout_dd7`` and ``ctrl_dropout_dd8`` of the gateway, which fail
       with ``+carrier_ctrl=20000003``, and ``ctrl_r1_sweep`` (R1 for every
       ``dd_shift`` from 5 to 15).
   * - R16
     - Pilot spacing 32 in the tracking stage of the FLL. Every reference
       updates the frequency with the same gain, and about 21 updates pass
       before a change reaches the references, so the loop oscillates and a
       pilot-to-pilot phase step wraps.
     - data corruption
     - A reference closer than 512 symbols to the previous one scales its
       update by its distance over 512. The carrier chapter gives the loop
       delay and the margin at every spacing.
     - ``carrier/fll_pilots_p32`` and the top-level ``qpsk_pilots_p32`` and
       ``qpsk_pilots_p32_noiseless`` of both builds.
   * - R17
     - A dropout with a carrier offset. The first symbols after the gap belong
       to a line without a slope and were rotated with slope 0, which turns
       them by the whole derotator frequency.
     - data corruption
     - A symbol whose line has no slope takes the word's applied frequency as
       its slope.
     - ``ctrl_dropout_cfo`` of both builds.
   * - R18
     - A dropout of about a thousand clocks at 2.4 Gbaud. The timing
       controller froze tau over the gap, so the instant grid came back up to
       half a symbol off, and the first frame locked while the loop was still
       pulling in carried bit errors without the abort flag.
     - data corruption
     - The controller advances tau over the discarded vectors and adds the
       time the gap lost beyond the vector period, with a step averaged over
       about 16,384 placements.
     - ``ctrl_dropout_16apsk_errors`` and the ``ctrl_dropout_sweep_*`` runs of
       the gateway, ``ictl/dropout``.
   * - R19
     - Pilot spacing 32 with the first data symbol off lane 0 gives 320 beats
       for a frame of 2,048 data symbols, against the 257 on which the
       output buffer's 256-beat stall budget rested. After a commit from
       frames without pilots, a 256-beat stall then dropped such frames.
     - frames lost
     - The output buffer chapter gives the arithmetic over every legal
       format: the gateway needs 289 rows and the telemetry build 193. The
       gateway buffers have 320 rows, a 256-row and a 64-row RAM bank, and the
       telemetry buffers keep 256 rows. The partial frame once seen with a
       larger gateway buffer came from the dropout test, which dropped the
       beats of the frame then leaving the port at the end of each case. The
       buffer had sent that frame whole.
     - ``obuf/worst_gateway``, ``obuf/worst_gateway_2g4``,
       ``obuf/worst_telemetry``, ``obuf/cut_data_end``,
       ``obuf/cut_data_end_backlog``, the top-level ``ctrl_stall_*`` and
       ``ctrl_dropout`` runs, and the ``obuf`` proofs on two banks.
   * - R20
     - A search decision while frames of the previous chain wait in the
       synchronizer's check engine. The waiting frame held back the new
       chain's first check, and a skip counted for the old chain could take
       the new frame's result. A silent check window passed, and the first
       check after a search used the frequency from before it.
     - frames lost, missed slips
     - A stop drops the waiting frames and results. A check needs non-zero
       energy. The search's frequency estimate replaces that of the frames
       armed before it arrived.
     - ``sync/stop_pending``, ``sync/stop_active``, ``sync/fade``,
       ``sync/freq_1pct``, ``sync/dropout_short`` and the top-level
       ``ctrl_acquire_fail_pending`` and ``ctrl_first_check_cfo1*``.
   * - R21
     - A 16-symbol unique word at 1 dB. The header engine refined the frame
       frequency from the two unique-word halves, truncated at the chain's
       symbol level, and lost about 3% of the headers. With frames a few
       symbols long, the header reference kept per frame parity was
       overwritten before the header's last code bits.
     - frames lost
     - The frequency is refined over unique word and decoded header, from
       halves normalized to a common scale, and the reference is kept per
       frame tag modulo 3.
     - ``sync/dr9_uw16_amp2048``, ``sync/dr9_uw16_amp512``, ``sync/short``
       and the ``dr9_uw16_long`` runs of both builds.
   * - R22
     - 37.5 Mbaud at decimation 32. The DC loop at its reset shift is a notch
       that removes about 1e-3 of the signal's energy, and no programming
       step raised the shift after acquisition.
     - target missed
     - An acquisition-then-tracking gear (``FRONT_GEAR``) steps the DC and IQ
       loops from a fast shift to the tracking shifts of ``FRONT_CTRL`` after
       reset or a restart.
     - ``frontend/front_gear``, ``frontend/front_fade_hold`` and the noiseless
       lowest-rate runs ``ctrl_rate_37m5_k5_*_noiseless`` (gateway) and
       ``ctrl_rate_9m375_k5_*_noiseless`` (telemetry), bounded at 38 dB.
   * - R23
     - A fade with valid high in lock, QPSK without pilots and pilot code 0.
       A silent header slices to the all-zero codeword, whose information
       matches that configuration, so a silent frame placed by the flywheel
       was accepted as good.
     - data corruption
     - A header matches only if one of its 96 symbols is non-zero, a flag
       carried with each code bit through the header engine's hold.
     - ``sync/fade_plain``.
   * - R24
     - A step commit in lock after a dropout. The timing controller moves the
       instant parity across the gap without counting the instants it coasts,
       and an on-time point without its mid-symbol partner still becomes a
       symbol, so the on-time strobe of symbol s can be 2s plus or minus one.
       The commit sequencer aimed at strobe 2s and switched one instant off
       the frame start.
     - wrong timing
     - The commit sequencer takes the parity of each placement, keeps the
       skew that breaks of the on/mid alternation add, and aims at 2s plus
       that skew, computed in the clock that reads the target.
     - ``commit/skew``, ``commit/upstream_thresholds``,
       ``ctrl_random_dropout_commit`` of both builds.
   * - R25
     - 8PSK at 20 dB with frames of 2 data symbols before the first MER
       window ends. The noise variance is that of 0 dB, and a metric
       difference below half an LSB rounded to an LLR of 0, the erasure that
       pads cut frames, so the hard decision of a clean symbol was lost.
     - data corruption
     - An LLR that rounds to zero keeps the sign of its metric difference;
       only an exact tie gives 0.
     - ``demap/llr_sign_kept``, ``telemetry/ctrl_short_frame_no_dropout`` and
       the short-frame runs of both builds.
   * - R26
     - The first acquisition after reset at a carrier offset of 0.5% of the
       symbol rate with pilots every 256 symbols. In the FLL's pull-in stage a
       frame is extrapolated from its unique word, the steps between pilot
       references can wrap and the slip check is off, so frames that matched
       no transmitted frame left without the abort flag.
     - data corruption
     - The FLL keeps a confirmed flag, set in its tracking stage and cleared
       by reset, ``clear``, ``enable`` low and the leave rule, and the carrier
       closes as aborted every frame with pilots that starts before it is set.
       Frames without pilots were left out until R29.
     - ``ctrl_dropout_cfo_unmatched`` of both builds.
   * - R27
     - A rate commit in lock at the layout of ``rdm_ictl``. The switch
       request entered at a port and ran through the withdrawal and the live
       decode to the placement, and missed setup by 214 ps after placement.
     - clock missed
     - The commit sequencer presents the request one clock ahead and the
       controller registers it, so the switch instant is unchanged, and a
       coast during a dropout takes tau from its own prefix, so the dropout
       level selects finished values only.
     - ``ictl/withdraw``, ``commit`` unit runs, the ``rdm_ictl`` and
       ``rdm_commit`` proofs, ``dr7`` of both builds.
   * - R28
     - A dropout or slip that cuts a frame of 8PSK at 147.3 Mbaud with pilots
       every 192 symbols from late in a pilot block to the fourth symbol after
       it. The synchronizer tagged the unfinished pilot block as data, so the
       aborted frame left with 1,380 symbols for a data field of 1,372.
     - wrong frame structure
     - The symbols of a pilot block that a cut or slip leaves unfinished are
       left out of the frame, and the data symbol before the block carries
       ``eof``. The scoreboard counts an aborted frame with more symbols than
       its data field as a structure error.
     - ``sync/cut_pilot_end``, ``sync/cut_pilot_after``,
       ``telemetry/ctrl_random_dropout_147m3``.
   * - R29
     - Synthesis of the gateway unit by unit. ``rdm_eq_filter`` was one flat
       module of 512 multipliers and its run was stopped for lack of memory at
       10.5 GB, ``rdm_eq_update`` had the same shape, and ``rdm_demap``
       stopped in technology mapping after 20 minutes. No figure existed for
       them, and they gave layout no blocks to place.
     - no sign-off figure
     - The filter is built from 8 symbol filters and the update from 16 tap
       updates, and the demapper's side paths are a module of their own
       beside its MER estimator and LLR unit. Each part is synthesized alone
       and its parent with it blackboxed, with the same arithmetic and
       latency.
     - ``make synth-gateway`` (equalizer and demapper rows of the README),
       every ``eq`` and ``demap`` unit run, ``eq_mer``, ``eq_gd_qpsk``,
       ``eq_echo_32apsk``, ``qpsk`` and ``dr12`` of the gateway.
   * - R30
     - Telemetry build at sps 2.4 in the average detector form. The vectors
       hold 1, 2, 2 symbols, and dividing each vector's error sum by its own
       count weighted the symbol of a one-symbol vector twice as heavily as
       the others, so the detector's self-noise reached the loop at the period
       of that pattern. The rms timing error was 1.02% of T at 20 dB and
       B_L*T 1e-3, and the measured B_L*T was 25% high at 1e-2.
     - target missed
     - The average divides by the mean count of the proportional moving
       sum's window, kept in a count history beside it. The average form's
       gains use the share of vectors that complete a symbol, min(1, v), in
       place of v. The average is the reset form and the sum the option.
     - ``loop/jit_*_avg``, ``loop/bl_tm_20db_avg``, ``loop/bl_20db_avg``,
       the ``_avg`` runs of ``runs_long``, ``ted/symbols``, ``ted/filter``,
       and the top-level ``timing``, ``acquire`` and ``ctrl_rate_*`` runs.
   * - R31
     - A signal that arrives more than 24 dB below the AGC target at the
       present gain: from reset at 16 LSB RMS, or a step of the input level by
       -30 dB in lock. Both AGCs took every such vector as a fade and held,
       and the in-band loop held the timing integrator too, so the signal was
       never acquired unless software overrode the gains.
     - hang (no lock without software)
     - A faint vector is a fade only once the loop has settled (its level
       average within 12 dB of the target), and the fade flag clears after 2^13 clocks
       together with the settled state, so the gain winds up again. The input
       level range is stated in the interface specification.
     - ``frontend/front_agc_weak``, ``frontend/front_level_step``,
       ``frontend/mfilt_agc_weak``, ``frontend/front_agc`` (a real fade still
       held), ``ctrl_gain_weak`` and ``ctrl_level_step_m30`` of both builds,
       and ``ctrl_gain_step`` of both builds in the long lists.
   * - R32
     - A dropout that hands the input over to another converter, and a frame
       of 256 data symbols at 37.5 Mbaud. The DC and IQ gear did not restart
       after the dropout, and at decimation 2^5 the IQ loops at their reset
       tracking shift of 12 wandered enough, with the line that the unique
       word and header put at DC, to give 37.24 dB noiseless MER (gateway).
     - target missed
     - The gear restarts on the dropout watchdog's ``start``. At decimation
       2^5 software sets ``iq_shift`` to 15. The line at DC (the mean of the
       unique word and header over the frame) falls on the converter offset
       at a carrier offset inside the DC notch and cannot be told from it,
       so the front-end chapter states the MER limit it sets, and a shorter
       data field or a less balanced unique word stays below 38 dB (README).
     - ``frontend/front_gear`` (restart on a dropout), ``ctrl_dropout`` runs
       (gear at its first step after each dropout),
       ``ctrl_dropout_37m5_gear`` of both builds, and the
       ``ctrl_rate_*_d256_*_noiseless`` runs of both builds.
   * - R33
     - The first acquisition after reset at 1% of the symbol rate without
       pilots. Frames extrapolated from their unique word while the FLL pulled
       in were not closed, and four frames per build left without the abort
       flag and matched no transmitted frame.
     - data corruption
     - Every frame that starts before the FLL has confirmed its frequency is
       closed as aborted, with or without pilots. The exception for frames
       without pilots rested on R30.
     - ``ctrl_first_check_cfo1_unmatched`` of both builds.
   * - R34
     - Frames of 2 data symbols without pilots. The next frame starts in the
       word that would examine the first block that is not full, and that
       start discarded the open run, so the FLL never formed a pull-in
       estimate and stayed in pull-in for a whole run.
     - loop never locks
     - A start in step closes the open run with the full blocks found so far.
     - ``carrier/fll_short_uw16``, ``fll_short_uw64``, ``fll_short_p32``,
       ``ctrl_dropout_short_qpsk`` of both builds.
   * - R35
     - Frames shorter than the loop delay of about 142 words. A pull-in
       estimate measured words steered before the previous update, so the
       pull-in stage overshot (``carrier/fll_uw_only_sync``), and with frames
       of 2 data symbols the delay spans ten estimates and the loop oscillates.
     - loop never locks, target missed
     - A run opens only 160 words after the last pull-in update, and each
       update discards the open run and the estimates in the pipeline. The
       carrier chapter states the confirmation bound that follows,
       ``10 (L + 1,700)`` symbols for frames of ``L`` symbols.
     - ``carrier/fll_uw_only_sync`` and the ``fll_short`` runs, each failing
       past its bound.
   * - R36
     - A dropout during which the carrier moves beyond the pull-in range. A
       loss of frame lock kept the confirmed frequency, so the frames of the
       next pull-in were not closed.
     - data corruption
     - A loss of frame lock starts a recheck. Frames that start meanwhile hold
       a provisional mark, and the first pull-in estimate after the gap drops
       the marks when it lies below twice ``interp_limit`` and otherwise
       makes them final and clears the confirmed flag.
     - ``ctrl_dropout_jump`` of both builds (a step of 1.5% of the symbol rate
       committed to the derotator in the gap), ``carrier/fll_lock_loss`` (a
       pass) and ``carrier/fll_lock_loss_jump`` (a fail).
   * - R37
     - The carrier's tag check in the top-level bench accepted an abort flag
       added on any end of frame, so the frames closed on a slip or before a
       confirmed frequency were checked by the scoreboard only.
     - check missing
     - A C model of the carrier's marks, fed with the feedforward model's
       words and the loop's confirmed and recheck state, checks the tags
       leaving the feedforward side, and each end of frame at the demapper
       input must carry the abort flag exactly as the tracking model put it
       out.
     - the ``car-mark`` and ``car-tag`` boundaries of every top-level run
       with the unit models on, ``ctrl_dropout_jump`` among them.
   * - R38
     - A reset of one clock in mid-traffic. The FLL's assertions on the
       sources of a frequency or stage change compared the value after the
       reset with the one before it and failed, although the reset itself
       had made the change.
     - false assertion failure
     - A reset in the clock before counts as a source of the change in both
       assertions.
     - ``ctrl_reset_access_1clk`` of both builds.
   * - R39
     - 8PSK at 30.7 Mbaud, roll-off 0.07, 20 dB, a step commit in lock
       (telemetry random seed 119, segment 3). The top-level testbench
       programmed the detector slope of roll-off 0.20 at every roll-off, so
       the loop ran at a third of its gain, absorbed the step slowly and a
       frame left with a bit error. At roll-off 0.10 the same error halved
       the bandwidth of the 32APSK MER runs, whose figures no user following
       the timing chapter would get.
     - wrong programming, bit error
     - The bench derives the slope from the run's roll-off and the samples
       per symbol after decimation of every run and random segment, and it
       programs the B_L*T that the timing chapter's table gives for the
       modulation and roll-off, from the self-noise analysis of
       ``scripts/timing_loop.py``.
     - ``telemetry/ctrl_random_24``, ``ctrl_random_bit_error_30m7``,
       ``_units`` and ``ctrl_random_commit_30m7``, ``eq_mer``, the
       ``impair_*`` runs of both builds; ``mer_r05_table`` and
       ``telemetry/impair_all_neg`` fail.
   * - R40
     - The ``fade`` run compared the MER of 4 frames after a fade with 3
       frames before it, but the noiseless MER drifts by about a decibel
       over a run without any fade, so the gateway run failed on the drift.
     - false failure
     - The run measures 16 frames before and after the fade and compares
       the frames after it with the same frames of a reference pass that
       restarts the channel and the block and leaves out the fade.
     - ``fade`` of both builds.
   * - R41
     - Frames gone or misplaced in lock at the reset ``check_thresh`` of one
       eighth: a fade with the noise still on and valid high, a change of
       frame structure committed while the channel switches at another
       frame, or a chain placed 49 symbols late by a copy of a frame start
       in user data. The check passes on noise, on data and on the repeated
       code bits of a header, a pass off the target cleared the miss count
       and a failed header did not count, so the synchronizer kept lock and
       delivered nothing.
     - hang, frames lost
     - A slip counts as a miss. In lock the headers of flywheel frames keep
       a second count against ``miss_limit`` that only an accepted header
       clears, and either count at the limit returns the synchronizer to
       search. Frames in lock are still accepted by their headers alone.
     - ``lost_fade``, ``lost_late`` and ``lost_format`` of ``dv/unit/sync``,
       ``ctrl_sync_lock_fade``, ``ctrl_sync_lock_format`` and
       ``ctrl_sync_lock_late`` of the telemetry build.
   * - R42
     - A step of the input level by -30 dB in lock at 2.4 Gbaud, back after
       about 42,000 clocks. Both gain loops held the step as a fade for
       2^16 clocks, longer than the low level lasted, and the in-band hold
       kept the timing integrator at the rate it had. The timing drifted to
       0.29 T off, and frames late in the hold left with bit errors and no
       abort flag.
     - data corruption
     - The hold lasts 2^13 clocks, which still bridges the fade of R9, and
       the gains then wind up to the new level (front-end chapter, Input
       level and fade).
     - ``frontend/front_level_step``, ``ctrl_level_step_m30`` of both builds
       (the step down).
   * - R43
     - The step back of R42. The step falls in a frame header, and the data
       of that frame arrive 30 dB above the level that the gains were set
       for, so the front end's output clips on each rail ahead of the
       derotator for about 780 clocks while the wideband gain comes down from
       its limit. At a carrier offset the clipping moves the phase of every
       point, and that frame and the next left without the abort flag with
       550 bit errors.
     - data corruption
     - No gain loop can follow within the symbols between the header and
       the data, so the frames are marked instead. The loud flags of the
       front end and of the matched filter mark every word that reaches the
       synchronizer while either is set, the mark travels with the word
       through the output delay, and the carrier closes every frame with a
       symbol in a marked word as aborted (carrier recovery chapter, Frames
       received at a loud level).
     - ``ctrl_level_step_m30`` of both builds, ``carrier/wrapper``,
       ``dv/unit/sync``.
   * - R44
     - A dropout a few symbols into a frame, with frames shorter than the
       synchronizer's output delay, or 32APSK through an echo with the
       equalizer in DD. The carrier loop rechecked its frequency and the
       equalizer restarted at the cut, while the frames received whole were
       still in the output delay and the carrier's line, so those frames
       left aborted or with bit errors.
     - data loss, data corruption
     - The synchronizer marks the loss of frame lock on the first word
       received after the cut, and the carrier loop and the equalizer react
       when that word reaches them.
     - ``ctrl_dropout_inflight`` of both builds, ``eq/dropout_hold``,
       ``carrier/wrapper``.
   * - R45
     - A step and matched-filter commit in lock at one vector per clock. The
       commit sequencer counted one clock between a placement on its ports
       and the switch of an upstream unit, but the samples-left and apply
       registers and the load in ``rdm_regs`` make it four, so the matched
       filter took the new set 4 vectors and the derotator 5 vectors after
       the vector that held the target instant.
     - rate switch off its frame start
     - The thresholds count the four clocks, and the derotator one vector
       more because it reads its settings in the clock of its vector. The
       matched-filter and derotator thresholds are rounded up to whole
       vectors at 2^k clocks per vector.
     - ``ctrl_commit_vector`` and ``ctrl_commit_vector_k2`` of both builds,
       ``commit/upstream_thresholds``.
   * - R46
     - A change of decimation committed in lock at a carrier offset of 0.47%
       of the symbol rate with the FLL held. The carrier formed the applied
       frequency of the words still in the synchronizer's output delay with
       the new step, although they had been derotated at the old sample rate,
       so a frame received whole before the commit left without ``aborted``
       and matched no transmitted frame.
     - damaged frame not flagged
     - The synchronizer carries the timing step of each word through its
       output delay (``o_step``), and the carrier takes it from there.
     - ``ctrl_commit_decim_hold`` of both builds, and the ``sync`` boundary
       (``o_step`` against the model) in every top-level run and in
       ``dv/unit/sync``.
   * - R47
     - An FLL clear committed in lock at a carrier offset of 0.8% with frames
       of 2,496 symbols. The clear applied after the start of its target
       frame had passed the carrier unmarked, while the derotator dropped the
       loop frequency at once for the later part of that frame, which left
       with about 1,300 bit errors and without ``aborted``.
     - damaged frame not flagged
     - While ``enable`` and ``clear`` are set, the carrier also gives a final
       mark to the last frame started at its input.
     - ``ctrl_commit_fll_clear`` of both builds, with the ``car-mark``
       boundary.
   * - R48
     - A silent fade of 40,000 clocks with valid high, longer than the 2^13
       clocks that the gain loops hold. Both gains wound up towards their
       limits, and when the signal came back the in-band gain was about
       19 dB above its settled value. The timing detector's gain grows with the
       square of the level, so the loop ran at many times its programmed
       bandwidth, its integrator left the symbol rate by far, and no frame
       was found again within the acquisition bound.
     - hang, frames lost
     - Each gain loop keeps a level average over about 16 vectors, and the
       in-band loop's output is loud while that average is more than four
       times its target (front-end chapter, Input level and fade). A loud
       in-band level holds the timing loop as a fade does, until the gain
       has brought the level back.
     - ``ctrl_fade_silent`` of both builds, ``frontend/mfilt_loud``.
   * - R49
     - The fix of R44 with a dropout at symbol 24 of a frame, 32APSK through
       an echo with the equalizer in DD. The last frame received whole ended
       5 symbols before the cut, so its last two data symbols travelled in the
       compactor's partial word of 7 real symbols, which is the marked word.
       The equalizer restarted with that word and filters a word only when
       the next one arrives, so the two symbols passed with the start taps,
       kept the echo and the frame left with 3 bit errors and no abort flag.
     - data corruption
     - The equalizer's frame lock falls with the word after the marked word,
       so the marked word is filtered with the taps that the frame was
       received under (equalizer chapter, Pipeline timing).
     - ``gateway/ctrl_dropout_inflight_uw24``, ``eq/dropout_hold``.
   * - R50
     - The run of R49 stopped at symbol 21. The compactor has no symbols
       buffered at the start, so its first flush word is 8 padding symbols,
       and the synchronizer's cut position is the end of that word. The last
       frame before the stop ends 2 symbols into the padding, so it counts as
       ending before the cut and leaves without ``aborted``, with zero points
       as its last two data symbols and 4 bit errors.
     - data corruption
     - A frame whose last symbol is a flush symbol, or in the gateway build
       one of the 4 symbols after it that the equalizer's taps reach, leaves
       with ``aborted`` and keeps its length (synchronizer chapter).
     - ``gateway/ctrl_dropout_inflight_uw21``,
       ``gateway/ctrl_dropout_inflight_near``,
       ``gateway/ctrl_dropout_inflight_sweep_14_20``, ``sync/dropout_pad_end``,
       ``sync/dropout_pad_near``, ``sync/dropout_pad_clear``.
   * - R51
     - Two dropouts of 30,000 clocks at 9.375 Mbaud, decimation 32, the second
       in the data end of the first frame in step after the first gap. The
       first frame acquired after the first gap started while the carrier
       loop's recheck was pending. Its recheck estimate comes from the next
       unique word, which had been received before the second gap but passed
       the loop in the flush, where the loop held on the dropout level at the
       port and discarded it. The frame left aborted on its provisional mark.
       The dropout frame rule also judged frames that the first gap had hit.
     - data loss, false failure
     - The loop holds from the word that carries the loss mark of the dropout
       until the input returns, and that word discards the estimates in the
       estimator's pipeline. The rule judges only frames begun after the
       previous gap.
     - ``ctrl_dropout_9m375``, ``ctrl_dropout_9m375_gap_rule`` (telemetry),
       ``ctrl_dropout_37m5``, ``ctrl_dropout_37m5_gap_rule`` (gateway),
       ``carrier/fll_dropout``.
   * - R52
     - A change of decimation committed in lock with the FLL held. The cut
       ends frame lock, which starts a recheck of ``F``, and the held loop
       discarded the estimate that decides it, so every later frame left
       aborted on its provisional mark.
     - data loss
     - The estimate decides the recheck also while the loop is held.
     - ``carrier/fll_lock_loss_hold``, ``ctrl_commit_decim_hold`` of both
       builds.
   * - R53
     - A noisy fade of 40,000 clocks with valid high in the gateway. Frame
       lock is lost, the FLL returns to pull-in, and a pull-in run over noise
       passes the signal test and moves ``F`` by 147 times ``interp_limit``.
       After a silent fade of 150,000 clocks the first estimate, formed while
       the gains come down, moved ``F`` by five times ``interp_limit``.
     - lock loss
     - After a loss of lock with a confirmed frequency, a pull-in estimate of
       at least ``interp_limit`` is held and moves ``F`` only when the next
       estimate agrees with it within ``interp_limit``. A run that fails the
       signal test drops the held estimate and disarms the stage switch
       (carrier chapter).
     - ``carrier/fll_fade_noise``, ``carrier/fll_fade_noise_jump``,
       ``ctrl_fade_noisy``, ``ctrl_fade_silent_long``, the
       ``ctrl_fade_noisy_*`` and ``ctrl_fade_jump*`` runs of both builds.
   * - R54
     - 37.5 Mbaud at decimation 32 with data fields of 16 and 256 symbols.
       The mean of the unique word and header over a frame is a line at DC
       that the front end's DC loop removes with the converter offset, so
       every symbol sits off its point by that mean (R32), 31.97 dB noiseless
       MER at 16 data symbols.
     - target missed
     - None. An offset estimate in the tracking section, a running mean of
       y - d over the data symbols, met 38 dB in these runs but took about
       5% of the point amplitude from wrong decisions during an FLL pull-in
       after a clear in lock and put bit errors into frames without the abort
       flag, so it was not kept (README).
     - ``ctrl_rate_*_d256_noiseless``, ``ctrl_rate_37m5_k5_d16_qpsk_noiseless``,
       ``ctrl_rate_37m5_k5_d1_qpsk_noiseless`` (fail), ``ctrl_commit_fll_clear``.
   * - R55
     - A silent fade of 32,000 to 42,000 clocks with valid high in the
       gateway. Both gains wind up past the hold, the signal returns far
       above the target, and the locks come back while the gains are still
       coming down. The equalizer adapted CMA from the start taps on that
       input and settled on a wrong solution below the DD switch, where the
       unique-word check does not run, so every later frame left wrong
       without the abort flag.
     - data corruption
     - The equalizer adapts only on a settled level: no in-band fade hold,
       neither gain stage loud, the in-band level within 6 dB of its target,
       and none of the last 1,024 words received marked (the level mark
       travels with the words, R58). In ``EQ_AUTO`` a CMA state that adapts 2^14 words
       without reaching the DD switch restarts at the next MER window below
       it (equalizer chapter).
     - ``eq/level_block``, ``eq/cma_stuck``, ``eq/cma_stuck_level``,
       ``eq/ctrl_level``, ``ctrl_fade_eq_relock_s12`` (both builds), the
       ``ctrl_fade_eq_relock_*`` and ``ctrl_fade_relock_*`` runs of the long
       lists, ``fade``.
   * - R56
     - A step of the input level down by 30 dB to 16 LSB RMS. Both gain loops
       take it as a fade and hold for 2^13 clocks, and the in-band loop's
       fade flag holds the timing loop, while the signal is present at a
       legal level. The timing drifts, and frames received during the hold
       left without the abort flag with up to 338 bit errors.
     - data corruption
     - The words received while the in-band loop holds a fade, while either
       gain stage is loud, or while the in-band level is more than 6 dB below
       its target, are marked like loud words, and the carrier recovery closes
       their frames as aborted (front-end chapter, Level flags). The DC
       estimate takes the mean residual of the hold when a hold runs out, so
       the unique-word and header line learnt at the old level is not left
       on the weaker signal.
     - ``frontend/mfilt_level_mark``, ``ctrl_level_hold_m30_8psk`` (both
       builds), the ``ctrl_level_hold_*`` and ``ctrl_level_step_m30_8psk_*``
       runs of the long lists (some still fail, README).
   * - R57
     - QPSK at 6 dB from 200 ppm and 1% carrier offset, frames of 2,240
       symbols with pilots every 1,024. The pull-in stage switched to
       tracking only when a pull-in estimate below twice ``interp_limit``
       armed the switch, and at 6 dB a noisy estimate of the frame with a
       small residual often failed that test, so carrier lock came one or
       more frames late, after 20,000 symbols on some channels.
     - target missed
     - Every pull-in estimate that is not held arms the switch, and a
       tracking estimate below ``interp_limit`` also switches when it agrees
       with the arming estimate within twice the limit (carrier chapter,
       Stage switch). The target was still missed on some channels until
       R61.
     - ``carrier/fll_pull_6db_uw32*``, ``ctrl_acquire_s*``,
       ``ctrl_acquire_drawn_*`` of both builds.
   * - R58
     - A level step back up after a hold of 47,000 symbols (gateway, 8PSK at
       4.05 samples per symbol), and a silent fade behind one or two halfband
       stages. The equalizer's level rule counted clocks after the present
       level flags cleared, while the words it adapted on had been received
       hundreds to thousands of clocks earlier, so it adapted on loud words
       and on words from the wind-up. Frames left with bit errors and
       without the abort flag, and after a fade a wrong CMA state lasted to
       the end of the run.
     - data corruption
     - The synchronizer's level mark travels on through the carrier's
       feedforward line (``o_ff_level_mark``), and the settle is counted in
       1,024 words after the last marked word. The unique-word check also
       runs in CMA, on magnitudes, and restarts the unit after two failed
       checks in a row (equalizer chapter).
     - ``eq/level_slow``, ``eq/uw_slip_cma``, ``eq/uw_glitch_cma``,
       ``eq/uw_glitch_dd``, ``ctrl_level_hold_back_8psk``,
       ``ctrl_fade_hb2_uw42``, ``ctrl_fade_hb1_uw33``, the
       ``ctrl_fade_hb_rand_*`` and ``ctrl_level_hold_back_rand_*`` runs of
       the long list.
   * - R59
     - A search hit while a frame of a stopped flywheel chain is still in
       its header at the header tap (telemetry, 8PSK behind three halfband
       stages, after a silent fade, a false acquisition and two slip
       placements cancelled by its failed header). The next frame took over
       the header slicer and the open header gave no result, so every later
       result was paired with the frame before its own, every decision came
       late and no frame left while lock was reported.
     - hang of the data path
     - The open header is given up as a skip that travels with the code
       bits through the decoder's latency, in order, and marks its frame
       done and not accepted. A frame cut short inside its header now has
       its ``eof`` (synchronizer chapter).
     - ``sync/cancel_overlap``, ``ctrl_fade_hb3_uw44`` (telemetry), the
       ``ctrl_fade_hb_rand_*`` runs of the telemetry long list.
   * - R60
     - A flywheel frame decided in the clock in which w_hat takes a new
       value. The RTL placed the frame with the new value, the C model and
       the synchronizer chapter with the old one.
     - model mismatch
     - The chapter and the C model now take w_hat as it is at the end of the
       decision clock, the newer estimate, which the RTL already used.
     - ``sync/refine_decide``, ``ctrl_fade_eq_relock_rand_s2``,
       ``ctrl_level_step_m30_8psk_sps3p7``.
   * - R61
     - The acquisition channels of R57. At 6 dB one pull-in estimate per
       frame is about as noisy as ``interp_limit``, and each update moved F
       by 0.6 to 0.8 of it, so the residual stayed near the limit for two to
       four frames and carrier lock came after 20,000 symbols on 9 to 39
       gateway and 3 to 9 telemetry channels. The switch to tracking could
       also come while the last pull-in update was still on its way to the
       words, so the first interpolated frame spanned two frequencies.
     - target missed, bit errors
     - In pull-in a tracking estimate over the same base frequency as the
       arming estimate, and agreeing with it, sets F from that base (fine
       update), and a far pull-in estimate takes 3/2 of the step unless the
       previous one had the other sign. The switch waits for settled words
       after a large update (carrier chapter, Updates, Fine updates, Stage
       switch and Confirmation bound).
     - ``carrier/fll_pull_6db_uw32*`` (CI and long), ``ctrl_acquire_drawn_*``
       and ``ctrl_acquire_s*`` of both builds (221 channels each),
       ``ctrl_level_m30_noiseless``, ``ctrl_commit_decim_hold``.
   * - R62
     - A second commit in lock requested as soon as the first has flipped
       the bank, and an ``other`` setting (``EQ_CTRL`` restart) committed in
       lock. The bank strobe rewrote the inactive frame bank while frames
       tagged with it were still between the synchronizer and the demapper,
       and the ``other`` group applied 1,280 to 1,650 symbols before its
       readers saw the target. A QPSK frame was demapped as 8PSK, and two
       frames before the target had bit errors, without the abort flag.
     - data corruption
     - A commit starts only once no word of the inactive bank is left in the
       chain (``rdm_cfg_bank``), a commit in lock stays in flight until its
       target has reached the demapper, and each reader of the ``other``
       group holds the old value until the target reaches it
       (``rdm_cfg_hold``, commit chapter).
     - ``commit/drain``, ``dr7_second`` (both builds), ``dr7_eq_restart``,
       ``dr7_second_2000`` (long lists).
   * - R63
     - A loss of frame lock without a dropout (a silent fade with valid
       high). The equalizer restarted at once, while the frames received
       whole before it were still in the synchronizer's output delay and the
       feedforward line, and three of them left with 21 to 32 bit errors and
       without the abort flag.
     - data corruption
     - Every loss of frame lock, and a fall of timing lock in frame lock, is
       marked on the first word received after it, and the equalizer holds
       both locks until that word has passed (synchronizer and equalizer
       chapters).
     - ``ctrl_dropout_inflight_fade`` (CI, listed for its last frame, README),
       ``ctrl_dropout_inflight_fade_1200`` (long list).
   * - R64
     - Telemetry, a level step of -20 or -30 dB behind three to five
       halfband stages. Single vectors of the narrowband signal rose above
       the faint level, each ended the AGC's fade and restarted its hold, so
       the hold never ran out and the DC estimate of the old level stayed.
       MER fell to about 9 dB with bit errors in frames in lock.
     - data corruption
     - A set fade flag ends early only on a vector within 12 dB of the
       target, and the loop settles on its level average (front-end and
       matched-filter chapters).
     - ``frontend/front_narrow_step``, the five ``ctrl_level_hold_*`` runs
       of the telemetry long list and ``ctrl_level_hold_37m5_k5_m20_back``
       (gateway).
