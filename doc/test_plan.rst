Test plan
=========

Every testbench is self-checking SystemVerilog run by Verilator with assertions
on, random initial state and a fixed seed. Expected values come from models
written from this specification: small reference models inside the unit
testbenches, and the C model over DPI (channel, frame builder, bit-exact
fixed-point receiver and floating-point receiver) in the top-level testbenches.
Each run has a cycle watchdog. A run passes only when it exits cleanly and prints
``TEST PASSED``.

Unit testbenches
----------------

=================  ==========================================================================
testbench          checks
=================  ==========================================================================
``ictl``           placements against a one-instant-at-a-time NCO, lane boundary, base 0 and
                   L-1, clamps, rate switch inside a vector, at its first and last instant,
                   on a lane boundary and after the window wrap, dropout, strobe count,
                   window-sum bound
``interp``         bit-exact interpolants, mu 0 and near 1, window edges, accuracy against a
                   band-limited signal at sps 2.4, 3.3 and 4.8, fixed latency, valid gaps
``ted``            one error per symbol at sps 2.4, 3.3 and 4.8 in both detector forms,
                   loop filter with the proportional moving sum, hold, clear, saturation
                   and lock detector
``loop``           closed loop of ``rdm_ictl`` and ``rdm_ted`` with an ideal interpolator:
                   lock with K off by 25%, mean and RMS timing error, measured B_L*T at
                   1e-4, 1e-3 and 1e-2 in both builds and at several alignments, dropout,
                   the same rms and bandwidth runs in the average detector form (``_avg``)
``compact``        pairing, order and packing over random counts and parities, buffer bound,
                   flush words and their flags on a dropout, reset in mid-flush
``decim``          bit-exact output for 0 to 5 stages in both builds, valid patterns, flush,
                   reset, saturation, passband ripple and alias rejection with tones
``frontend``       DC, IQ and AGC loops, freeze and override, both gains held through a
                   fade and the fade reported, the DC and IQ gear, its hold through a
                   fade and its restart on a dropout, the weakest stated level from
                   reset (both gains), a level step of -30 dB held for exactly 2^13
                   clocks and then acquired, and the step back, derotation, ramp and its
                   rescale, matched filter impulse response, saturation counts, the loud
                   flag after a fade longer than the hold and none with the gain frozen
                   or overridden, the fade-hold and low flags against the model, and a
                   step of -28 dB whose flags cover the hold and the wind-up (R56)
``sync``           Golay decoding, search, lock, misses, loss of lock, slips, header failure
                   and mismatch, unique words of 16 to 64 symbols, pilots, noise, header
                   tags, dropouts in the unique word, header, data and pilots, cuts, bank
                   flips at frame starts, reset, a frame that ends on padding or within the
                   equalizer's reach of it (R50), a search hit on a frame whose header
                   overlaps a cancelled frame's open header (R59), a flywheel decision in
                   the clock of a w_hat update (R60); both instances against the C model
                   as at the top level
``commit``         immediate commits out of lock, the minimum lead (R4), back-to-back
                   requests, decimation change, loss of lock, dropout, reset in mid-commit,
                   the dropout watchdog
``carrier``        feedforward references with the zero-mean pilots, interpolation, remainder
                   interpolation on the applied derotator phase, extrapolation without
                   pilots, the DR12 frame, mixed pilot spacing, pilots every 32 symbols
                   without interpolation, saturation, reset, a rejected zero reference,
                   slips with the slope-filter restart and with derotator steps between
                   unique words; the FLL loop closed around the feedforward section with a
                   bit-exact estimator model, pull-in from +2% and -2%, hold, dropout,
                   rescale, clear, leaving tracking on loss of lock and on the estimate
                   set, 120 frames at 1 dB without a leave, a recheck decided while the
                   loop is held (R52), pull-in runs over noise and at the arithmetic floor
                   after a loss of lock that must not move F, with and without a carrier
                   that really moved (R53), pull-in of the gateway frame at 6 dB within
                   15,000 symbols of frame lock (R57); the ``rdm_carrier`` wrapper in both
                   builds
``track``          phase and frequency tracking for every modulation, unique-word phase
                   replacement checked bit-exactly for frames starting in every lane, slips
                   and the aborted frame, dropout, hold, the slicer against its rules, 8PSK
                   frames of 16 data symbols from an initial phase of 1.2 rad
``eq``             bit-exact equalizer against a model: CMA then DD on echo and group-delay
                   channels at QPSK and 32APSK, automatic switch, the tracking phase
                   rotation (DR11), two banks with pilots, mode and freeze changes, reset,
                   lock loss, unique-word restarts one symbol early and late, the fade (R2),
                   saturation, no write while the level is not settled and the CMA bound
                   with and without level changes (R55), level marks that arrive 150 words
                   after the flags, a CMA state a symbol off and single unique-word failures
                   in CMA and DD (R58)
``demap``          LLRs of every modulation against a model, ring ratios at their ends and
                   random, noise-variance override and saturation, MER windows, a bank per
                   symbol (DR7), reset
``obuf``           random and long ``tready`` stalls, a 256-beat stall without a drop,
                   stalls that end at the first beat of the frame with the most beats,
                   admission and whole-frame drops, abort, a stale open frame, dropout
                   completion, the abort marker, R1, reset, AXI4-Stream stability
``regs``           reset values and access types against the software header, PSLVERR cases
                   including APSK in the telemetry build, commit strobes per group, counters,
                   every interrupt source set, masked and cleared, the capture buffer (fill,
                   PSLVERR, wait state, reset in mid-capture)
``ram``            the ASAP7 macro tiling of the RAM wrapper, and that macro-mapped shapes
                   do not hold read data past the cycle after the read
``ram_model``      the same bench on the simulation model, whose read data is valid only in
                   the cycle after a read, and the model's idle read pattern against the
                   interface chapter (``scramble_sequence``)
=================  ==========================================================================

The C model checks itself under ``make test`` (``test-model``): the Golay code,
the pilot block, the constellations, the floating-point receiver's BER against
theory, and the SciPy filter designs against the committed matched-filter sets.

Top-level tests
---------------

Both builds run the same tests unless marked. Unit boundaries from the front end
to the compactor, the decimator, the equalizer, the tracking section, the
demapper and the output buffers are compared with the bit-exact model on every
clock, each model fed with its unit's own inputs. The carrier feedforward section
is compared word by word with its model, in order and at a fixed latency, and
the telemetry soft stream is compared beat by beat with the demapper model's
soft symbols passed through the output buffer's admission model. The
synchronizer is compared with its own bit-exact model in every run, as described
below. Every control run
checks the invariants: strobes equal symbols in order and every step between 1.0
and 2.5 samples. The rate, stall and random runs also compare every saturation
counter with its events, and the event counters and status registers that the
models produce (demapper, tracking section, equalizer, output buffers) with the
models.

======================  =======================================================================
run                     checks
======================  =======================================================================
``reset``               PREADY and ``tvalid`` low in reset, an access and a sample in the first
                        cycle after reset, reset in mid-traffic and re-acquisition
``qpsk``                frames end to end with valid gaps, LLR signs against the sent bits
``qpsk_pilots``         the same with pilot blocks
``backpressure``        random and 256-beat stalls without drops, longer stalls with
                        whole-frame drops counted and no partial frame
``timing``              RMS timing error after lock against the channel's true delay
``ber_short``           BER against theory at two points
``qpsk_uw16``           acquisition and clean frames with a 16-symbol unique word
``dr9_uw*``             frames in lock at 1 dB with unique words of 16, 32 and 64 symbols
``acquire``             timing and carrier lock points in symbols from 200 ppm and 1% carrier
                        offset at 6 dB with pilots every 1,024 symbols (DR1)
``pullin_*``            FLL pull-in from +2% and -2% of the symbol rate
``frames_*``            8PSK, 16APSK and 32APSK frames with LLRs against the model, and in
                        the long runs the ring ratios at both ends of their range, with the
                        channel's constellation built from the programmed ``DEMAP_RING``
                        values
``dr7``                 a modulation change between frames of 4 mod 8 data symbols;
                        ``dr7_second`` (both builds) a second commit to other frame
                        registers requested as soon as the first has flipped the bank, with
                        every frame before each target demapped with its own modulation
                        (R62); ``dr7_eq_restart`` an ``EQ_CTRL`` restart committed in lock,
                        with the frames before the target clean; ``dr7_second_2000`` the
                        second commit with data fields of 2,000 symbols (long lists)
``dr11``                32APSK without pilots with a residual frequency offset
``dr12``                N 2,047, P 1,024, unique word 64: MER of the last segment (gateway)
``slip_*``              a phase step in mid-frame: slip counted, damaged frame dropped or
                        aborted, next frame clean
``eq_*``                equalizer convergence on group-delay and echo channels, the 38 dB
                        noiseless 32APSK MER target, mode and freeze under traffic, reset
                        (gateway)
``fade``                a fade with valid high and recovery (R2), the MER of 16 frames after it
                        against the same frames of a reference pass without the fade
``mer_r*``              noiseless MER with the matched-filter sets of roll-off 0.05, 0.10, 0.35
                        (``mer_r05`` at B_L*T 2e-4, ``mer_r05_table`` at the table's value)
``ctrl_rate_*``         rates and decimation factors, decimator bit-exact, timing error;
                        the ``_d256_*_noiseless`` runs measure the noiseless MER with data
                        fields of 256 symbols at the lowest rate of each build, QPSK and 8PSK
``ctrl_level_*``        the weakest stated input level (16 LSB RMS) from reset, and a step of
                        the whole input by -30 dB in mid-stream and back, each followed by
                        clean frames, with the two gains together moved by the step
``ctrl_acquire*``       lock from reset at Es/N0 6 dB, 200 ppm and 1% carrier offset,
                        counted from the first input sample against 20,000 symbols;
                        ``_s24_mp`` the worst channel (2.4 samples per symbol, -200 ppm,
                        +1%, roll-off 0.35), and the long lists sweep 12 channels per build;
                        ``ctrl_acquire_drawn_s<n>`` a channel drawn from seed n (see below)
``ctrl_fade_*``         zero samples with valid high for 40,000 clocks while the FLL tracks:
                        F stays within one ``interp_limit`` and clean frames follow within
                        the acquisition bound (``_silent``, R48); the same bound on F during
                        the fade and the recovery, lock within 20,000 symbols after the fade
                        and clean frames after it, for the fade with the noise on at 20 and
                        25 dB (``_noisy``, ``_noisy_25db``), a silent fade inside the gain
                        hold (``_silent_short``) and one of 150,000 clocks
                        (``_silent_long``, long lists), R53; ``ctrl_fade_noisy_<dB>db_<k>k_s<n>``
                        the noisy fade at 10, 15 and 20 dB for 10,000 and 40,000 clocks on
                        several seeds, and ``_cfo05_*`` at a carrier offset of 0.5%, where F
                        must end within one ``interp_limit`` of the channel's offset (long
                        lists); ``ctrl_fade_jump*`` a silent fade in which the carrier steps
                        by 1% (``_neg`` -1%, ``_1p5`` 1.5%, ``_10k`` a fade of 10,000 clocks)
                        once frame lock has gone, after which every frame leaves clean or
                        aborted and F ends within one ``interp_limit`` of its value less the
                        step
``ctrl_fade_eq_*``      noiseless QPSK, unique word 32, data field 200, no pilots, roll-off
                        0.2 at 2.6 to 3.4 samples per symbol: zero samples with valid high
                        for 32,000 to 42,000 clocks, longer than the gain hold, then the
                        same signal for 80,000 symbols. Lock must come back within 20,000
                        symbols of the end of the fade, and every frame that starts
                        20 / B_L*T symbols after it must leave clean. ``EQ_STATE``, the MER
                        and the equalizer counters are printed. ``_rand_s<n>`` (long lists)
                        draws the unique word (24 to 64 random symbols), a data field of 100
                        to 300 symbols, QPSK or 8PSK, pilots, the rate and the fade length
                        from the seed
``ctrl_level_hold_*``   8PSK at 20 dB, unique word 32, 454 data symbols with pilots every
                        128, 3.22 samples per symbol, +128 ppm: signal and noise stepped by
                        -30 dB to 16 LSB RMS after lock and held for 60,000 symbols or
                        more. From the step on, a frame without the abort flag must be
                        clean unless it starts out of lock or less than 20 / B_L*T symbols
                        after lock is regained, with lock read from ``LOCK`` and the two
                        lock-loss counters every 32 clocks. The last four frames of the run
                        must leave clean, and the run goes on until they start 20 / B_L*T
                        symbols after the last regain. ``_r25`` and ``_r30`` change the
                        roll-off, and ``_rand_s<n>`` draws QPSK or 8PSK, 2.4 to 4.4 samples
                        per symbol and roll-off 0.2 to 0.3 from the seed (long lists)
``ctrl_sync_lock_*``    frame lock given up and the frames found again after a fade with the
                        noise on (``_fade``), a change of frame structure committed while the
                        channel switches at another frame (``_format``) and a chain placed
                        late (``_late``) (R41)
``ctrl_corner``         strobes on a lane boundary and instants at the window wrap
``ctrl_commit``         rate commits in lock with and without a change of decimation, R4, R5,
                        back-to-back requests
``ctrl_commit_lost``    a step commit in lock, frame lock lost by a fade before its target,
                        a second step commit out of lock, and no return of the first step
                        (R7)
``ctrl_commit_vector``  step and matched-filter commits in lock requested from 150 clocks
                        before to 30 clocks after a frame start enters the port, with the
                        vectors at which the derotator and the matched filter take the new
                        set against the vector that holds the target instant (R45);
                        ``_k2`` at decimation 4
``ctrl_commit_*``       ``_decim_hold`` a change of decimation in lock at a carrier offset of
                        0.47% with the FLL held (R46), ``_fll_clear`` an FLL clear committed
                        in lock at 0.8% with frames of 2,496 symbols (R47), neither with a
                        damaged frame that leaves without ``aborted``, and ``_decim_hold``
                        with at most the cut frame lost after each commit (R52)
``ctrl_dropout``        dropouts in the unique word, header, data and pilots, during a stall,
                        and R1, each with the front-end gear back at its first step;
                        ``ctrl_dropout_37m5_gear`` one dropout in the data at 37.5 Mbaud;
                        ``ctrl_dropout_37m5`` (gateway) and ``ctrl_dropout_9m375``
                        (telemetry) the whole list at the lowest rate of the build;
                        ``ctrl_dropout_gap_rule`` and the ``_gap_rule`` runs of those two
                        the whole list with every frame judged by ``+gap_rule``: a frame
                        begun after the previous dropout and received whole before the next
                        leaves clean and without the abort flag, and a later frame clean or
                        aborted;
                        ``ctrl_dropout_inflight`` a dropout a few symbols into a frame while
                        several frames received whole are in the synchronizer's delay and the
                        carrier's line, in the gateway 32APSK through an echo with the
                        equalizer in DD, and those frames leave clean and without the abort
                        flag (R44); ``ctrl_dropout_inflight_uw24`` the gateway case at symbol
                        24, where the last frame received whole ends in the marked word (R49);
                        ``ctrl_dropout_inflight_uw21`` at symbol 21, where that frame ends in
                        the padding of the first flush word and leaves aborted (R50);
                        ``ctrl_dropout_inflight_near`` at 1,200 Mbaud stopped at symbol 12,
                        where 3 real symbols follow that frame; ``_sweep_14_20`` (and
                        ``_sweep``, 14 to 26, long lists) the stop at every symbol in turn,
                        with the last frame before each stop clean or aborted and never with
                        bit errors and no abort flag; ``ctrl_dropout_inflight_fade`` the
                        same stop made as a silent fade with valid high, every frame received
                        whole before it clean (R63, listed, README), and ``_fade_1200`` at
                        1,200 Mbaud (long list)
``ctrl_dropout_dd*``    ``ctrl_dropout`` with ``EQ_CTRL.dd_shift`` 7 and 8 (gateway, R15)
``ctrl_r1_sweep``       R1 once for every ``dd_shift`` of its range (gateway) or once
                        (telemetry), with the equalizer in DD before each dropout and the
                        output buffer model checking the zero beats of the cut frame (R8)
``ctrl_stall_*``        ``tready`` low on exactly 256 edges at the highest beat rate (gateway
                        32APSK at 2.4 Gbaud, telemetry LLR and soft streams at 600 Mbaud
                        8PSK) without a drop, then longer stalls that drop whole frames,
                        counted and equal to the frames missing at the port
``ctrl_stall_end_*``    the same with stalls that end as the next frame arrives, which leave
                        the most beats stored when it is admitted, and a 257-clock stall
``ctrl_stall_worst_*``  ``ctrl_stall_end_*`` with the format of the most beats per frame (pilot
                        spacing 32, 2,048 data symbols, a 17-symbol unique word so that the
                        first data symbol moves one lane per frame, 320 beats), and with pilot
                        spacing 64 (``ctrl_stall_p64_*``, 288 beats)
``ctrl_first_check*``   no unique-word miss counted at the first check after the search
                        decision, with a 64-symbol unique word and no carrier offset or 1% of
                        the symbol rate either way at the input, and with the 32-symbol word
                        at +1% (``_uw32``)
``ctrl_capture``        capture armed at once and at a frame start, reads while filling and
                        after, against the tracking model's output words, reset in
                        mid-capture
``ctrl_irq``            interrupt sources from lock, MER, commit, dropout, buffer drops and
                        aborts, capture, header mismatch and saturation, each raised,
                        masked, enabled and cleared
``ctrl_irq_rare``       the other sources from channel events: header failure and cycle
                        slip (a half turn over the last 16 header symbols), unique-word
                        miss (a half turn inside the unique word), timing slip and its
                        frame drop (two samples lost), soft-stream drop and abort
                        (telemetry), timing lock loss (a fade)
``ctrl_random_*``       segments drawn from the seed: modulation, samples per symbol after
                        decimation (2.4 to 4.8, so any symbol rate of the build), decimation
                        (up to 2 in CI, up to 32 in the long runs), unique word of 16, 32, 36,
                        48 or 64 symbols, data length, pilots and their spacing, roll-off 0.05
                        to 0.35, APSK ring ratios, then output stalls, dropouts and step
                        commits in lock; every frame delivered matches a transmitted one
                        with no bit error beyond the channel's symbol errors (APSK without
                        noise, after 10 frames);
                        ``ctrl_random_dropout_commit`` pins a dropout, a step commit in
                        lock and a second dropout (QPSK)
``ctrl_dropout_*``      one segment with one dropout, reduced from a random seed: frames after
                        re-acquisition clean (16APSK), re-acquisition with a 16-symbol unique
                        word, and a data field of 2 symbols (8PSK, and QPSK with at least 20
                        clean frames after the dropout)
``impair_dc_iq``        converter DC offset of 5% of full scale and IQ imbalance of 1 dB and 5
                        degrees with 200 ppm: lock points, front-end estimates against the
                        channel, noiseless MER of at least 38 dB and clean frames after lock
``impair_ramp_*``       Doppler ramp of 10 kHz/s with ``DEROT_RAMP`` programmed (``reg``) and
                        with the FLL alone (``fll``), and a stress ramp far beyond the
                        specified rate (about 1e-4 of the symbol rate over the run) cancelled
                        by the register (``stress``), same checks
``impair_all``          the DC offset, the IQ imbalance and the ramp of the opposite signs
                        with -200 ppm and a first-order all-pass channel (coefficient 0.3 in
                        the gateway, its limit, and in the telemetry build 0.05, and -0.05
                        in ``impair_all_neg``, beyond its limit of 0.02), same checks;
                        ``impair_all_ap02`` and ``impair_all_neg_ap02`` run the telemetry
                        limit with eight more MER windows, and ``impair_all_ap03`` keeps the
                        telemetry build at 0.3, where it measures 32.4 dB
``qpsk_pilots_p*``      QPSK frames with pilot spacing 32 and 64 symbols
``ctrl_reset``          resets while a capture fills, a commit is in flight, a dropout is under
                        way and the output is stalled, each followed by an access and a sample
``ctrl_reset_access*``  three-clock resets in mid-traffic: while a frame leaves the LLR port,
                        with a byte write in the first cycle after it, and inside the access
                        phase of a read and of a byte write, which must complete in the
                        second cycle after reset against the reset register values; the
                        ``_1clk`` run repeats them with one-clock resets
``ctrl_level_*``        input level: acquisition from reset at 30 dB below the AGC target,
                        noiseless and at 20 dB, and at 20 dB below it, inside the AGC's gain
                        range, a step of -30 dB and back after lock, and the full-scale input
                        (see below)
``ctrl_*_d256*``        data fields of 256 symbols at the lowest symbol rate of the build
                        (decimation 32): noiseless QPSK and 8PSK MER of at least 38 dB with
                        every frame clean, and a dropout in the data field followed by R1
======================  =======================================================================

The drawn acquisition runs (``ctrl_acquire_drawn_s<n>``, ``+case=drawn``) hold the frame
and loop settings of the acquisition target: QPSK, a 32-symbol unique word, 2,048 data
symbols, pilots every 1,024 symbols, Es/N0 6 dB, ``FLL_GAIN`` with pull_shift 5 and
track_shift 8, and ``FLL_LIMIT`` 606. The channel is drawn from the run seed alone, in
this order:

* samples per symbol at the converter, 2.40 to 3.20 in steps of 0.01 (1,800 to 2,400
  Mbaud in the gateway, 450 to 600 Mbaud in the telemetry build, without decimation)
* roll-off, 0.20 to 0.35 in steps of 0.01
* symbol-clock offset, +200 or -200 ppm
* carrier offset, +1% or -1% of the symbol rate
* carrier phase, uniform over a turn in 1,024 steps
* channel delay, uniform over one symbol in 256 steps

``+pin_sps``, ``+pin_rolloff``, ``+pin_ppm``, ``+pin_cfo``, ``+pin_phase`` (radians) and
``+pin_delay`` (converter samples) replace one draw and leave the others of the seed as
they were. The run prints the drawn channel and the FLL's pull-in estimates.
``LOCK`` and ``FLL_STATE`` are read back to back over APB from the first input sample,
as software polls them, and a lock point is the count of input symbols, from the first
input sample, once both reads that first saw the lock have returned. A run fails when its
frame, channel or FLL programming lies outside the target's conditions. The search stops once timing lock and
carrier lock are held together, or at 40,000 symbols, and both points must be at most
20,000 symbols. The run then follows the frames that the channel begins after the later
of the two points. The first two of them must leave matched and not aborted, with no
more bit errors in all than the uncoded QPSK BER at 5.8 dB gives, plus four standard
deviations and two, and lock must hold until they have left, read back to back. No frame closed after the last frame
begun before lock may leave unmatched, and no frame of the run may leave malformed.
The CI lists hold four pinned channels at several seeds each: 2.75 samples per symbol,
roll-off 0.29, -200 ppm and +1% (``_s3_sps275_r29_mp``, ``_s65_...``, ``_s68_...``),
2.71, 0.28, -200 ppm and +1% (``_s66_sps271_r28_mp``, ``_s67_...``), 2.72, 0.21, -200
ppm and -1% (``_s67_sps272_r21_mm``, ``_s73_...``) and 2.45, 0.34, +200 ppm and +1%
(``_s2_sps245_r34_pp``, ``_s67_...``, ``_s68_...``), and the gateway list also seeds 3,
40 and 43. The long lists hold seeds 1 to 160 of both builds, less those of the CI
lists, and the 16 corners of the ranges (2.40 and 3.20 samples per symbol, roll-off
0.20 and 0.35, both signs of both offsets) at two seeds each (``_s161_sps240_r20_pp``
to ``_s192_sps320_r35_mm``). ``make acquire-sweep`` runs every acquisition channel of
both builds and prints one line per channel.

The input-level runs use QPSK with pilots every 1,024 symbols, 200 ppm and a carrier
offset of 1% of the symbol rate at the top rate of the build. The front end chapter
states no lowest input level, so the weak runs take 30 dB below the AGC target at the
reset gain (an RMS magnitude of 16 LSB). The channel applies each level step to signal
and noise together, ahead of the converter (``+level_step=sample:dB``). A step at
sample 0 sets the level from reset, and a later one is moved to the middle of the
header of the next frame, so that no data symbol has its pulse across the step.

The front end chapter also states that a signal which the AGC could bring to the
target from unity gain is never held as a fade, and ``ctrl_level_m20_20db`` checks
this at 20 dB below the target.

Timing and carrier lock (frame lock with pilot interpolation) must be reached within
200,000 symbols of reset, which allows the requirements' 20,000 symbols after the front
end's AGC has slewed over its whole range at the reset shift. The interface specification
lets frames that start before lock carry bit errors without the abort flag, but the level
runs fail such a frame as delivered wrong (an aborted frame off the frame layout
is printed and not failed, because a slip can take the last symbol off a frame), and
every frame that the channel begins after lock must be clean. The timing error is then measured against the
channel's true delay, and its RMS and mean together must be at most 1% of T. After a
later step the block has 100 frame periods, in which nothing may be delivered wrong, and
must then be locked and meet the same checks. The full-scale run takes the level at
which the largest magnitude that the roll-off 0.20 signal can reach (1.968 times its
RMS) is 2,047, which is 6.1 dB above the target, and fails if the converter clips. An
RMS magnitude at full scale (12 dB above the target) clips the converter itself and is
not run.

The impairment runs use the top symbol rate of the build with 32APSK (gateway) or
8PSK (telemetry), roll-off 0.10 and pilots every 1,024 symbols. The front end
acquires with small DC and IQ shifts and steps up to large ones before the MER is
measured, as its chapter advises, because the sign-based IQ statistics jitter.
At the specified Doppler rate the frequency moves by less than one derotator
frequency LSB over a run of this length, so ``impair_ramp_reg`` and
``impair_ramp_fll`` cannot fail from the ramp itself. The stress run is the one
that checks the ramp arithmetic where it sits. The random test programs the
search threshold at its reset value.

A random segment draws only from its own generator, seeded by the run seed and the
segment number, so ``+segment`` replays one segment alone and a plusarg of the same
name pins any draw (``+trace`` prints the event pulses at the register file, and
``+frame_log`` every frame at the port with the frames lost so far).
Every frame that leaves with the abort flag must carry the beat counts of a whole
frame of the run's format at one lane alignment, with zero beats after the cut.
The probe that checks a step commit in lock numbers on-time strobes and
synchronizer symbols from reset. After a dropout it takes the distance between
the two numbers from the first symbol that the compactor delivers, so the commit
is checked to the instant after dropouts as well. A gap between two instants is
judged only when the instant that leads it was placed while the probe was armed.
``ctrl_random_commit_61m0`` (gateway, seed 116, segments 0 to 2 with one event
each) keeps the case in which, at decimation 32, the first gap after arming was
judged against the steps of the previous segment. APSK segments commit their own
step again and check only the completion.

The channel model also decides every data symbol as an ideal receiver would, from
the transmitted point and the noise projected on that symbol's own pulse at the
true instant and phase. A symbol that this decision gets wrong is a channel symbol
error. A delivered frame may differ from its transmitted frame only in the bits
of such symbols, and every bit error is logged with its frame, its symbol and the
ideal decision. At 20 dB the 8PSK symbol error rate of an ideal receiver is
about 6e-8, and segment 3 of ``ctrl_random_6`` (seed 101) meets one such error,
on channel symbol 15318, in both builds (``ctrl_random_8psk_channel_error``). The
fade, the all-pass and the echo of the channel are not undone by the ideal
decision, which uses the fade gain only.

Two more segments are kept on their own. ``ctrl_random_32apsk_data16`` (gateway,
segment 1 of ``ctrl_random_2`` without events, 60 frames) holds noiseless
32APSK frames of 16 data symbols, which need the unit CMA radius on the known
fields of the equalizer chapter. ``ctrl_dropout_65m7_undecided`` and
``ctrl_dropout_65m7_trimmed`` (telemetry, segment 1 of ``ctrl_random_5`` with its
dropout alone) cut a 629-symbol frame at 65.7 Mbaud and decimation 8 at symbol
249, before its unique-word check returns, and at symbol 300, after it. The first
frame is dropped whole and the second leaves with the abort flag.

After a dropout the test waits for three clean frames that the channel began after
the input returned. At low word rates the delay lines of the synchronizer and the
feedforward section still hold up to three short frames from before the gap, and
those reach the port without a new acquisition, so they are not counted.

After an output stall longer than the buffer can absorb, the next two frames must
reach the port within two frame periods and 5,000 clocks of the end of the stall.
Every frame dropped whole at the buffer meanwhile adds one frame to wait for and one
frame period of room, because the frames behind it arrive a frame later. At
decimation 32 a frame period is 3,000 to 22,000 clocks and a drawn stall lasts up to
three of them. ``ctrl_random_stall_47m4`` (segment 0 of ``ctrl_random_11``) and
``ctrl_random_stall_drop_37m5`` (segment 1 of ``ctrl_random_7`` in QPSK) keep
the two cases, a stall of 2.6 frame periods and a frame dropped late in a stall.

The runs keep ``CARRIER_CTRL`` at its reset value, so ``amp_enable`` is 0 in
the gateway, where the equalizer sets the gain, and 1 in the telemetry build.

The synchronizer is compared with its transaction-level model (``rdm_sync.c``)
at the ports of ``rdm_demap_sync`` on every clock of every run of both builds,
also in the runs that switch the other unit models off. The model is fed with
the unit's own inputs and is written from the synchronizer and frame format
chapters. Every output word is compared at the specified latency with its
points, frequency, flush flags, symbol number, the 8 tags and the beat count. The
events and the status fields (state, lock, last header, frame id) are compared as
ordered sequences, one per event or field, each item with its partner from the
model in the same clock. Three more comparisons are made on every clock:
the frequency estimate w_hat inside the unit (``o_omega`` of
``rdm_demap_sync_issue``), the 24 code bits of every header as sliced, before the
decoder, and the outputs to the commit sequencer (``o_next_valid``,
``o_next_sym``, ``o_frame_len``, ``o_arm``, ``o_arm_sym``). The search peaks and
the phase reference of each frame are checked through the decisions and code bits
they lead to. The word delay and the tag structure against the frame
format are also checked on their own. A mismatch in any of these comparisons
fails the run.

The long runs (``runs_long`` and ``runs_long_*`` lists, ``make test-long``,
outside CI) are the BER sweep from 1 to 8 dB with 10^6 symbols per point, the
long timing and DR9 runs, the ring-ratio ends, further rates, commits and random
seeds, the DR10 bandwidth at 37.5 Mbaud, and the 10^9-sample strobe count and
10^8-sample window-sum bound of ``rdm_ictl``.

Coverage
--------

``make coverage`` (``dv/scripts/coverage.sh``, outside CI) builds every unit testbench and
both top-level testbenches with Verilator line and user coverage, runs the lists that CI runs
(``runs`` and ``runs_*``, not ``runs_long``), merges the databases with ``verilator_coverage``
and reports line and branch coverage of ``rtl/*.sv`` and the covergroup bins, per file and in
total. The two top-level benches go one after the other, ``TOP_JOBS`` runs at a time, beside
the unit benches. Given benches as arguments, the script builds and runs only those and
merges the results that the other benches left in the same folder, naming the tree that each
was measured on. Branches are the if, else, case and ``?:`` arms, each counted once per
source position over every instance and both builds.
Line coverage is taken on the design files only. Expression coverage is not collected.

The target is 90% of the lines and 90% of the branches, and every bin hit or listed with its
reason. It is not met when a bench does not build or has no result, when a run fails, when a
passing run leaves no database, when a run listed as a known failure passes, when a bin
exclusion matches no bin, or when an excluded bin is hit. A listed known failure adds nothing to the figures.

Cover points
~~~~~~~~~~~~

The covergroups sit in bind modules under ``dv/coverage``, one per RTL module that they
observe, so no RTL file changes. ``coverage.sh`` compiles a bind module into a bench only
when the bench compiles its RTL module. Every covergroup is sampled on the clock, or by an
explicit sample call where one clock can hold several events, and uses plain crosses only.
Verilator merges the bins of every instance and both builds by file and bin name, so a bin
such as ``symbols[8]`` is reachable only in the gateway build, and the report reads the bins
from the merged database.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - File
     - Covergroup
     - Bins
   * - ``rdm_cov_ictl.sv``
     - ``cg_place``
     - On-time instants (symbols) per non-empty placement, 0 to L/2, crossed with the
       base-point case and with the window wrap. The base-point case is eta, the movement of
       the first instant from one vector to the next (next tau minus tau), in the cases eta
       >= 1, eta < 0 and 0 <= eta < 1. The window wrap is ``on_edge`` when the next instant
       falls exactly on the window edge (next tau 0), ``last_lane`` when the last instant of
       the vector has base point L - 1, and ``interior`` otherwise.
   * - ``rdm_cov_ictl.sv``
     - ``cg_switch``
     - Lane (base point) of the instant at which a rate switch is applied, 0 to L - 1.
   * - ``rdm_cov_top.sv``
     - ``cg_decim``
     - Active decimation (0 to 5 stages) when frame lock is gained.
   * - ``rdm_cov_top.sv``
     - ``cg_commit``
     - Commit kind at the request (out of lock, decimation change in lock, in lock) crossed
       with the field of the last symbol that left the synchronizer (none, unique word,
       header, data, pilot).
   * - ``rdm_cov_top.sv``
     - ``cg_dropout``
     - Field of the transmitted frame (unique word, header, data, pilot) that holds the first
       sample lost in a dropout. It is read from the channel model at the dropout start,
       because the synchronizer removes or retags the frame that a cut trims.
   * - ``rdm_cov_sync.sv``
     - ``cg_transition``
     - Synchronizer state before and after each change (search, acquire, lock).
   * - ``rdm_cov_sync.sv``
     - ``cg_event``
     - Unique-word miss, slip, slip drop, header failure, header mismatch, lock gain, lock
       loss and cut, crossed with the state at the port in the clock of the event.
   * - ``rdm_cov_sync.sv``
     - ``cg_format``
     - Modulation crossed with pilots on and off and with the unique-word length (16, 17 to
       31, 32, 33 to 63, 64) of every frame start that leaves the synchronizer.
   * - ``rdm_cov_obuf.sv``
     - ``cg_obuf``
     - Level band (empty, up to a quarter, a half and three quarters of the buffer's beats, below
       full, full), length of each run of ``tready`` low (1, 2 to 15, 16 to 255, exactly 256,
       257 to 1,023, 1,024 or more), frame drop and abort, and the level band at a drop.
   * - ``rdm_cov_regs.sv``
     - ``cg_error``
     - Every cause of PSLVERR: misaligned, unmapped, write to a read-only register, frame
       length, APSK in a build without it, decimation, step out of range at a commit,
       capture read with no capture available.
   * - ``rdm_cov_regs.sv``
     - ``cg_irq``
     - Every bit of ``IRQ_STATUS`` set.
   * - ``rdm_cov_capture.sv``
     - ``cg_capture``
     - Capture armed at once and at a frame start, and a capture of each mode filled.

Bins that cannot be hit are taken out of the total by a ``bin`` row of
``dv/coverage/exclusions.tsv``, with the reason. Bins that can be hit but that the CI runs miss
are listed by a ``missed`` row, which keeps them in the total and counts them as missed.

The report reads the bins that each covergroup declares from its source, with array bins
sized for the gateway build, and the target is not met when one of them is not in the merged
database (a bench did not build or run, or a bind module was not compiled in) or when the
database holds a bin that no source declares.

Results
~~~~~~~

The unit figures come from ``make coverage`` on this release, every CI run of every unit
bench. The coverage build of the gateway top-level bench took 103 minutes on a machine
shared with other builds, so ``make coverage`` did not reach the top-level runs in the time
available and failed on the missing results. The top-level benches were therefore built with
the script's options and their CI runs run one by one with the same arguments, and the
databases were merged with the unit databases through ``verilator_coverage`` and
``report.py``. Every CI run of the telemetry bench that is not a known failure passed (48),
and 57 of the 58 of the gateway bench passed (``ctrl_rate_37m5_k5_qpsk_noiseless`` had not
finished and is not in the figures).

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Measured over
     - Lines
     - Branches
     - Bins hit
   * - unit CI runs
     - 98.9% (5,750 of 5,812)
     - 96.4% (1,697 of 1,760)
     - 199 of 225 present, 10 excluded (the top-level bins are not in these benches)
   * - top-level CI runs, both builds
     - 98.1% (5,701 of 5,811)
     - 95.5% (1,681 of 1,760)
     - 198 of 258, 10 excluded
   * - all CI runs merged
     - 99.0% (5,763 of 5,823)
     - 96.7% (1,707 of 1,766)
     - 233 of 258, 10 excluded, 25 listed as missed

The 25 missed bins are 13 frame formats (10 in 16APSK or 32APSK and 3 in 8PSK) that no CI run
sends, 10 commit kinds crossed with a field that no CI request fell on, and decimations of 8
and 16, which only the long lists lock at. Each reason is in the exclusion file. The target is
not met. Beside the missed bins, ``x_kind_state.lock_loss_x_acquire``, excluded as
unreachable, was hit once in every gateway top-level run and never in the telemetry runs or
the synchronizer bench. It came from a sample at time 0, before the first reset. The clock
of the testbench falls there when its random initial value is 1, and the bind module then
read its own registers at their random initial values (in the gateway bench a
``lock_loss`` with the state acquire, among other events). The synchronizer cannot produce
it, because a loss and the return to search leave in the same clock, and
``a_lock_loss_in_search`` in ``rdm_demap_sync`` now asserts that. ``rdm_cov_sync.sv`` no
longer samples before the first reset. The figures above were measured before that change.
The other bind modules sample registers that are loaded in the same way and still take
that first sample.

The line and branch exclusions are listed in ``dv/coverage/exclusions.tsv``, each with its
reason: property declarations, constant functions evaluated at elaboration, and default arms
of cases that cover every value of their selector.

Formal
------

``make formal`` (``dv/formal/run.sh``, in CI) runs the SymbiYosys tasks of every folder under
``dv/formal``, then the same properties as concurrent assertions in Verilator. Each folder holds
a harness around one unit that writes every property twice: as immediate assertions of one
expression for SymbiYosys and as concurrent assertions for the folder's Verilator testbench,
which drives the harness with random stimulus for 200,000 clocks with resets in between. A task
passes only when SymbiYosys reports PASS, so a failure, an undecided induction, an error or the
time-out fails the target. A bounded proof holds for the stated number of clocks from reset.
Tasks whose names begin with ``long_`` are too slow for CI and run only under ``make
formal-long``.

The harnesses read internal registers of the unit where a property or an induction invariant
needs them. The reference models inside them (an NCO, an admission model, full-precision
arithmetic) are written from the unit chapters.

.. list-table::
   :header-rows: 1
   :widths: 10 16 46 14 14

   * - Unit
     - Size
     - Properties
     - Result
     - In Verilator
   * - rdm_ictl
     - 4 lanes
     - Every placement equals a one-sample-at-a-time NCO (count, base point and mu of every instant, next tau) for any programmed step and correction, so for every clamped step from 1.0 to 2.5, with rate switches. Every base point lies inside the window. Tau, the step pipeline and the switch distance equal the reference.
     - proved, k-induction depth 4
     - ``tb_ictl_formal``, 4 and 16 lanes
   * - rdm_ictl
     - 16 lanes
     - as above
     - bounded, 7 clocks, in ``make formal-long`` (see below)
     -
   * - rdm_ictl
     - 4 lanes, and 16 lanes in ``make formal-long``
     - The window sum equals the stored increments, every increment lies within L 2^33 and W within ``WIN`` L 2^33, so W cannot wrap.
     - proved, k-induction depth 4
     - as above
   * - rdm_ted
     - 4 and 16 lanes
     - The proportional and integral steps, the integrator and the correction equal the full-precision values clamped to their ranges. The integrator holds under hold and dropout, and every clamp of the integrator or the correction is counted in ``int_sat``.
     - proved, k-induction depth 2
     - ``tb_ted_formal``, 4 and 16 lanes
   * - rdm_obuf
     - ROWS 4, DATA_W 16, DROPOUT_WAIT 4, whole frames
     - Stored beats leave in order and once each, no beat leaves that was not stored, and ``tlast``, abort and count leave as stored. The padding is zero, ``o_stat.level`` is twice the rows counted by the admission model, and the payload is held while ``tready`` is low.
     - bounded, 16 clocks
     - ``tb_obuf_formal``, both environments
   * - rdm_obuf
     - as above, with cut markers, stale frames and dropouts
     - The same, with the level rule counting pad records, and every pad beat zero with count 8, with ``tlast`` and abort on its last beat only.
     - bounded, 14 clocks
     - as above
   * - rdm_obuf
     - whole frames, a clock between frames
     - A closed frame with ``tready`` high waits at most 5 clocks for a handshake.
     - bounded, 22 clocks
     - as above
   * - rdm_obuf
     - ROWS 3, so that the row pointers wrap short of a power of two
     - The same as the first row.
     - bounded, 14 clocks
     - ``tb_obuf_formal``, three-row environment
   * - rdm_obuf
     - ROWS 3 over two RAM banks of 2 and 1 rows
     - The same as the first row, with the second bank addressed only below its depth.
     - bounded, 14 clocks
     - ``tb_obuf_formal``, two-bank environments
   * - rdm_compact
     - 4 and 16 lanes
     - At most 7 symbols are held, held plus new symbols are at most 16, the flush count stays below ``FLUSH_WORDS``, flush flags come only with ``o_valid``, and a flush clock without a full word empties the buffer.
     - proved, k-induction
     - the unit's own assertions
   * - rdm_commit
     - 4 lanes, HOLD_VECTORS 4
     - ``done`` is never set with ``pending`` or ``in_flight``, a pending request starts in the next clock when idle, each group applies at most once per commit, and the switch is requested only while its commit is placed, with a stable step.
     - proved, k-induction
     - ``tb_commit_formal``
   * - rdm_commit
     - as above
     - Out of lock with no new request, the unit is idle within 14 clocks.
     - bounded, 30 clocks
     - as above
   * - rdm_commit
     - as above, in lock
     - No cut, flush or immediate apply. The target starts at the next unarmed start and stays on the frame grid. The switch strobe is twice the target and at least the lead after the strobes placed at the start. The bank applies while the target is unarmed, and the target is armed only after the bank has flipped. ``ted`` applies with ``i_switch_done`` and after every upstream group, ``other`` only when the target start has left the synchronizer, and ``done`` only after every group.
     - bounded, 10 clocks with the upstream latencies set to 0, in ``make formal-long`` (see below), and each of the switch, ``ted``, ``other`` and ``done`` covered within 10 clocks in CI
     - ``tb_commit_formal``, for commits that keep lock

Environments and bounds
~~~~~~~~~~~~~~~~~~~~~~~

The ``rdm_ictl`` harness holds reset for the first three clocks, which the unit chapter
requires to fill the step pipeline, and leaves every other input free. Its placement proof
uses the ``bitwuzla`` solver, which proves the 4-lane case in 90 s on a loaded machine. The
16-lane placement is left to ``make formal-long`` and bounded to 7 clocks, because
k-induction at 16 lanes did not decide within 30 minutes. Reset holds clocks 0 to 2, the
first vector is placed empty in clock 4, and clock 5 places the first instants from tau 0
for every clamped step, which gives every count from 7 to 16 and the wrap into the next
vector. Clock 6 checks those instants and places the next vector, where a rate switch can
apply at any instant. Later vectors and the rejoin after a dropout are proved at 4 lanes
only. The window-sum tasks take ``o_count`` and ``o_place_valid`` as
free inputs whose count is at most L, which the placement tasks prove.

The ``rdm_ted`` harness cuts the two gain products of stage 6 into free values, so the loop
filter is proved for any detector output. The gain products themselves cannot overflow
because each is declared as wide as the sum of its operand widths.

The output buffer proofs are bounded because the admission model and the output queue give
no small inductive invariant at 4 rows. The depths reach the first drop, a pad record and a
full buffer from reset.

The in-lock commit environment keeps frame lock, no dropout and the active decimation, and
models the synchronizer and the register file as the commit chapter states them: a fixed
frame length of at least 113 symbols (a 16-symbol unique word, the header and one data
symbol), a next start that moves on by one frame each time it is armed and whose strobe
2s + K (K the parity skew, within 2^20) stays within 4,096 strobes of the placed strobes, no arm while ``o_arm_hold`` is high, an output that never
passes the next unarmed start, strobes that grow by the placements of ``rdm_ictl``, at most
``LANES`` per placement, ``i_switch_done`` only with the placement that holds the switch
strobe, and a bank that flips 1 to 8 clocks after its strobe. Symbol numbers stay below 2^23
and strobe numbers below 2^24, so the wrap of both is left out. The in-lock tasks set the
five upstream latencies to 0, which leaves a lead of 5 L strobes, so a commit requested in
the first clock after reset raises the switch in clock 3, applies ``ted`` in clock 8 and
``other`` and ``done`` in clock 9. The proof is bounded to 10 clocks, and the ``reach`` cover
task shows each of these reached within that depth. At the shipped latencies the switch lies
at least LEAD / LANES = 63 clocks after the start, so that lead is checked only by the
concurrent assertions of ``tb_commit_formal``. An induction over the same properties did not close, because in states that cannot be
reached the target search lets the frame count between the next start and the target grow
without a bound that the solver could find.

Not proved: the output buffer beyond the depths above and at its shipped size, the zero-beat
counts of cut frames beyond the empty layout, the upstream thresholds of a commit in lock,
and that the switch is requested more than ``LANES`` strobes before its target, which the
unit's own assertion checks in simulation.

Mutants
-------

``make mutants`` (``dv/mutants/run.sh``, in CI) applies each row of ``dv/mutants/mutants.tsv``
(a one-line fault) to its own copy of the tree and runs the unit testbench named in the row,
the row's catching run first, after that bench has passed without the fault. A row is killed by
the first run that fails. A row whose bench passes every run is a survivor. It passes only when
it is listed in ``dv/mutants/equivalent.tsv`` and its proof of equivalence passes, and otherwise
fails the target unless it is waived in ``dv/mutants/waivers.tsv`` (at most two rows) or listed
in ``dv/known_failures.txt``. A row that does not build, whose line is gone or whose bench fails
without it fails the target. The target ends with ``mutants: N passed, N failed``, where passed
counts the killed and the proved rows, and each verdict line gives the row's time, and the time
of its proof.

A proof passes only when its tool reports a pass, so a failed, undecided or timed-out proof
fails the row. A row with a script in ``dv/mutants/eqy`` is proved by it, against the tree and
the mutated copy: an ``.eqy`` script must leave eqy's ``PASS`` file, and a shell script must exit
0 within ``MUTANT_PROOF_TIMEOUT`` (1,200 s). Other rows get a generic eqy script over the
mutated module. The shell scripts build AIG miters with Yosys and prove them with ABC, because
structural hashing merges the two copies' identical logic, which the SMT engines of eqy had to
show equal bit by bit.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Row
     - Why the fault changes no output
     - Proof
   * - M03
     - ``fresh_r`` feeds only the assertion on ``i_place_valid``, which is compiled out under
       ``SYNTHESIS``.
     - ``M03.eqy``, with the branch and Horner submodules as blackboxes (they are the same
       files in both trees), so that the partitioning stays short.
   * - M18
     - A window below 3 and a window of 3 or below are both clamped to 3.
     - ``M18.eqy``.
   * - M51
     - With ``dist_r`` equal to ``LANES`` both branches give the same split.
     - The generic eqy script.
   * - M59
     - For QPSK every point of the set is the same point, so the mutated member mask makes
       the other points members in place of point 0, and the least metric over each half and
       over both halves is unchanged.
     - ``M59.sh`` ties ``i_mod`` to each of its four values in a wrapper
       (``M59_case.sv``), for ``HAS_APSK`` 1 and 0, so that every point is a constant. The
       eight cases cover every input. Each miter is proved by ABC's ``dprove`` (sequential
       equivalence from the zero state, which covers every output from the sixth clock,
       because the pipeline has no feedback and no reset).
   * - M74, M115, M121
     - Given in ``dv/mutants/equivalent.tsv``.
     - Their own eqy scripts.
   * - M122
     - The mutated reset value adds one block to the run sum in the second clock after reset.
       The first block of the next run overwrites the sum before any estimate, so ``o_valid``
       and ``o_sat`` are the same, and ``o_est`` differs only while ``o_valid`` is low.
       ``rdm_carrier_fll`` reads the estimate only in the clock after its valid (``pv_r``), and
       the carrier testbench uses it only under ``est_valid``, so no test can see the
       difference.
     - ``M122.sh`` builds two miters from ``M122_miter.v`` with the block terms into the run
       sums as free inputs, and both copies start from the same arbitrary state
       (``aig_tie_init.py``). The first compares ``o_valid``, ``o_sat``, ``run_done`` and the
       run sums at ``run_done``, with helper invariants over the original's block pipeline
       (the mutated flags differ only right after reset, and before a block reaches the sum
       every later block and run end follows a first block), proved by ``dprove``. The second
       shows that a valid estimate follows a run done 17 clocks earlier and depends on the
       run sums of that clock only, unrolled over 20 clocks from any state and proved by
       ``iprove``. Together they give the same ``o_est`` whenever ``o_valid`` is high.

No row is waived.

Rows left the table when their line was rewritten, removed or did not build. Each is back with
its first fault and id on the line that now does the same job, except where no such line
exists. None of them was a survivor when it left: M04, M13, M26 and M44 were dropped when the
lines were re-pointed, and M22 when its line was rewritten, while the known failures listed only
M12 and the waivers M03 and M18. M14 left before any recorded run, and M111 and M112 never
built.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Row
     - Line now
     - Verdict
   * - M04
     - ``rdm_compact.sv``, the pending point's reset, which now also clears on a dropout
       (``!i_rst_n`` to ``i_rst_n``)
     - Killed by ``compact/full_gw``.
   * - M13
     - ``rdm_demap_sync_search.sv``, the pick of a pair in the search tree (the first ``&&``
       to ``||``)
     - Killed by ``sync/search_low``.
   * - M14
     - ``rdm_demap_sync_hdr.sv``, the header index less the header length (that ``-`` to
       ``+``)
     - Killed by ``sync/uw64_pilots``.
   * - M22
     - ``rdm_obuf.sv``, the pending write, now the count of the two-row write queue (one row
       pending after reset)
     - Killed by ``obuf/long_stall``.
   * - M44
     - ``rdm_eq_error.sv``, the output valid, now the last bit of the valid chain (set by
       reset)
     - Killed by ``eq/cma_dd_qpsk_gd``.
   * - M26
     - None. The vector sequence number it changed was removed from ``rdm_ictl``.
     - Not in the table.
   * - M111, M112
     - ``rdm_carrier_slope.sv``, unchanged. The fault makes a cast width negative
       (``HIGH_W - 17`` and ``LOW_W - 16`` at ``DELTA_W`` = 22).
     - The copy does not build, so the rows stay out.
