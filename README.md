# Rouen-DEMOD

Rouen-DEMOD is a parallel satellite downlink demodulator in SystemVerilog. It takes
L complex 12-bit samples per clock on one clock near 360 MHz, decimates by up to
32, recovers symbol timing with a parallel Gardner loop that places up to L
interpolation instants per clock, synchronizes to a framed signal, recovers the
carrier with an FLL, a pilot-aided feedforward section and a decision-directed
tracking loop, equalizes (gateway build), demaps QPSK, 8PSK, 16APSK and 32APSK
to 6-bit max-log LLRs and streams them out on a 256-bit AXI4-Stream master.
Control and status are on APB4.

Two builds share every RTL file:

| build | top | lanes | sample rate at 360 MHz | symbol rate | extras |
|---|---|---|---|---|---|
| gateway | `rdm_gateway` | 16 | 5.76 GS/s | 37.5 Mbaud to 2.4 Gbaud | T/2 equalizer, 16APSK and 32APSK |
| telemetry | `rdm_telemetry` | 4 | 1.44 GS/s | 9.375 to 600 Mbaud | QPSK and 8PSK, 16-bit soft-symbol stream |

## Block diagram

```
 i_smp (L x 12-bit I/Q)
   |
   v
 rdm_front --> rdm_decim --> rdm_derot --> rdm_mfilt --+------------------+
 DC, IQ, AGC   0 to 5        NCO, ramp,    49-tap RRC  |                  |
               halfbands     FLL steering  in-band AGC v                  v
                                  ^               rdm_ictl -----------> rdm_interp
                                  |               tau, prefix, place    8-tap Farrow,
                                  |               rate switch           Horner on mu
                                  |                  ^                     |
                                  |                  +----- rdm_ted <------+
                                  |                         Gardner, PI,   |
                                  |                         compensator    v
 rdm_regs (APB4, shadow and       |                                   rdm_compact
 banked config, counters,         |                                   8-symbol words,
 capture, interrupt)              |                                   dropout flush
 rdm_commit (frame-boundary       |                                        |
 commits), rdm_dropout            |                                        v
                                  |                                 rdm_demap_sync
                                  |                                 search, flywheel,
                                  |                                 Golay header, tags
                                  |                                        |
                                  |   rdm_carrier                          v
                                  +-- FLL <----------------------- feedforward section
                                                                   references, delay line,
                                                                   phase line
                                                                        |
                                                     (gateway) rdm_eq <-+-> (telemetry)
                                                      T/2 CMA/DD-LMS    |
                                                                        v
                                                                 tracking section
                                                                 DD-PLL, slip at UW
                                                                        |
                                                                        v
                                                                   rdm_demap
                                                             QPSK to 32APSK LLRs, MER
                                                                        |
                                                                        v
                                          rdm_obuf (LLR) [rdm_obuf (soft), telemetry]
                                                                        |
                                                                        v
                                                            AXI4-Stream, tuser, tlast
```

## Features

These are built and exercised by the tests named in `doc/test_plan.rst`. Where
a top-level run of a feature fails, it is in the known-issues list below.

- Front end: DC removal, IQ gain and phase correction and wideband AGC, each with
  freeze and override, every saturation counted, and a gear that steps the DC
  and IQ loops from fast acquisition shifts to slow tracking shifts after reset
  and after every dropout, with the loops held through a fade for at most 2^13
  clocks, so that input levels from 16 LSB RMS to full scale are acquired
  without software.
- Decimator: five bypassable polyphase halfband stages sized for their own rates,
  a gearbox back to L-sample vectors, counted saturations, flush on a change of
  decimation.
- Derotator: 32-bit NCO with programmed frequency, Doppler ramp rescaled on a
  change of decimation, FLL steering, frequency tag on every vector.
- Matched filter: 49-tap symmetric RRC with programmable coefficients, each
  at the width that its tap needs (10 to 15 bits, a write outside the range
  refused with PSLVERR), and an in-band gain loop at its output.
- Timing recovery: parallel prefix placing up to L instants per vector with a
  32-bit fraction, exact lane-boundary handling, a two-part prefix for a rate
  switch at an instant inside a vector, 8-tap cubic Farrow interpolators
  evaluated by Horner's rule with one multiply per stage, Gardner detector with
  errors carried across vectors, PI loop filter with a delay compensator and a
  moving sum on the proportional path, bounded window sum, lock detector, and
  the symbol timing carried across a dropout by the time the gap lost.
- Word compaction to 8-symbol words, T/2 pairs in the gateway, flagged flush words
  after a dropout.
- Frame synchronizer: differential unique-word search at 8 offsets per word,
  flywheel lock with coherent checks and a miss limit, slip detection, Golay
  (24,12) header decoding with the spare bits checked and silent headers
  rejected, frame frequency refined over unique word and decoded header,
  header and check words
  rotated by the frame frequency minus each word's applied derotator frequency,
  header symbols passed on as known symbols, per-symbol tags and beat counts,
  cuts on a dropout.
- Carrier recovery: two-stage FLL (multi-lag estimator over the unique word and
  header, then reference-to-reference tracking, left only on loss of frame lock
  or when the mean of 64 clipped pull-in estimates is far off), zero-mean pilot
  blocks, rejection of references of zero magnitude,
  feedforward phase and amplitude references with interpolation of the remainder
  after the applied derotator phase, a unique-word slope filter that follows
  the anchors against its own prediction, a check of every reference against
  the step predicted by the filtered unique-word slope, decision-directed tracking
  loop with a slicer per constellation, unique-word phase replacement, and
  cycle slips from either section counted and closing their frame as aborted,
  frames that start before the FLL has confirmed its frequency, or while it
  rechecks it after a loss of frame lock, closed as aborted, and so are frames
  received while the front end's or the matched filter's level is loud.
- Equalizer (gateway): 16-tap T/2 filter, CMA then decision-directed block LMS
  with a delayed-LMS pipeline of 22 words, error sliced after the tracking
  rotation, lock gating, unique-word check with restart, freeze and tap readback
  from the clock after the select.
- Demapper: max-log LLRs for QPSK, 8PSK, 16APSK and 32APSK with programmed ring
  ratios, a modulation per symbol from its bank, noise-variance scaling from the
  MER estimator with counted saturation; an LLR that rounds to zero keeps the
  sign of its metric difference, so only an exact tie gives 0.
- Output buffer of 640 beats in the gateway build (a 256-row and a 64-row RAM
  bank) and 512 in the telemetry build, with whole-frame admission, whole-frame drops, the
  abort flag, completion of cut frames with zero beats that carry the symbol
  counts of the frame layout, and AXI4-Stream backpressure; the same buffer
  serves the telemetry soft-symbol stream.
- Registers: APB4 slave with PSLVERR rules, shadow set with commits at frame
  boundaries in lock (one in flight, status readable), two frame configuration
  banks, 46 saturating event counters, a 4,096-symbol capture buffer and a level
  interrupt from a write-one-to-clear status register. The software header is
  `sw/rdm_regs.h`.
- Dropout watchdog: the pending vector is discarded, the loops hold, the chain is
  flushed, the frame being received is cut and frames received whole are
  delivered whole. The loss of frame lock is marked on the first word after the
  cut, and the carrier loop and the equalizer react when that word reaches them.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible,
SymbiYosys with yices, eqy with bitwuzla, ABC (`yosys-abc`), ccache, Python 3
with NumPy, SciPy and docutils, and a C compiler. `.ci/run` installs ccache and
the Python packages, fails when any other tool is missing, and runs the CI
targets on a clean clone in one `make -j` so that the mutants and proofs overlap
the top-level runs.

| command | what it does | where it runs |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything -Werror` on both builds, Verible formatting of `rtl/`, and every document parsed by docutils without a warning | CI |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net | CI |
| `make test` | the C model's self-check and the SciPy filter check (`test-model`), every unit testbench, and the `runs` and `runs_ctrl` lists of the top-level testbenches of both builds | CI |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs applied to copies) whose unit bench passes its own tests, the run named in the row first; a survivor has passed every run of its bench, and a row listed in `dv/mutants/equivalent.tsv` is proved first and passes only when its proof passes (the row's own eqy or shell script in `dv/mutants/eqy`, or else a generic eqy script), its bench running only when the proof does not; `MUTANT_ONLY`, a regular expression over row ids, keeps part of the table (for example `MUTANT_ONLY='M7[235]' make mutants`) | CI |
| `make formal` | SymbiYosys on `rdm_ictl`, `rdm_ted`, `rdm_obuf`, `rdm_compact` and `rdm_commit` at small sizes, and the same properties as concurrent assertions in Verilator; every task is its own make job, so `make -j` runs them side by side, and `make formal-slow` is the output buffer and `rdm_ictl` proofs alone | CI |
| `make formal-long` | the proofs too slow for CI: `rdm_ictl` placement and window sum at 16 lanes, and the commit in lock | outside CI |
| `make coverage` | line and branch coverage of `rtl/*.sv` and the bins of the covergroups in `dv/coverage` over the CI runs of every testbench, with the exclusions of `dv/coverage/exclusions.tsv` (about 40 CPU minutes) | outside CI |
| `make test-long` | the `runs_long` and `runs_long_*` lists: the 10^9-sample strobe count, the 10^8-sample window-sum bound, the 1e-4 loop-bandwidth runs, the BER sweep, the gateway `timing` run and the long timing runs, the long acquisition and DR9 runs, ring-ratio ends, DR7 at 32APSK, equalizer convergence at the other modulation, `impair_ramp_reg` and `impair_ramp_fll` of both builds, the telemetry all-pass runs beside the stated limit, further rates, commits, dropout sweeps, first checks and random seeds, DR10 at 37.5 Mbaud, the noiseless runs at the lowest rates, the fade, level-step and noisy-fade grids, DR9 with unique words of 32 and 64 | outside CI |
| `make acquire-sweep` | every `ctrl_acquire_drawn_*` and `ctrl_acquire_s*` run of both builds, one line per channel with its timing and carrier lock points, in `BUILD/sweep/table` | outside CI |
| `make synth` | OpenROAD-flow synthesis (slang front end, `-noabc`, ASAP7 with the fakeram macros) and OpenSTA at the slow corner on data pins, one SDC at 360 MHz: `synth-gateway` unit by unit (the largest units as parts, `rdm_demap_sync` with only its correlator and coherent check blackboxed), `synth-telemetry` whole; `synth-whole-gateway` is the one-run flow | outside CI |
| `make pnr` | the OpenROAD flow through routing (`PNR_ROUTE`) or detailed placement (`PNR_PLACE`) for the telemetry build whole and the gateway unit by unit, setup at WC and hold at BC read into one table by `syn/pnr_summary.py`, then the routed `rdm_commit` in Icarus from X (`pnr-gls`) | outside CI |
| `make test-<unit>` | one unit testbench, for example `make test-ictl` | by hand |
| `VERILATOR_EXTRA='-fno-inline' make test-sync` | the bench builds of a test target with further Verilator options, split on spaces and placed after the bench's own, with the builds unchanged when it is unset | by hand |

The test command is `make test`. A run passes when it exits 0 and prints
`TEST PASSED`. Every PASS, FAIL or KNOWN line gives the run's wall time, and a
bench first prints its build time; both are kept in `times` in the bench's
build folder. Runs listed in `dv/known_failures.txt` are known failures: they are
reported but do not fail the target, and each one is in the known-issues list
below. Top-level runs go three at a time (`TOP_JOBS`). `RUN_ONLY`, a regular
expression over run names, keeps part of a list (for example
`RUN_ONLY='acquire|pullin_.*' make test-top-gateway`). `.ci/run` starts the
slow proofs first, the two-bank output buffer proof before the others, and
prints its total time. Make reaches the
mutants only after the later goals have started, so they run at the end. A unit
bench with more than four rows in the mutant table is compiled in small files,
so that a mutant recompiles only the files around its line, and the other
benches in four large files, which build faster.

CI runs every unit run and, at the top level, the `runs` and `runs_ctrl` lists
of both builds. These hold every run that covers a row of the design review,
the short cases kept after fixes, the random seeds `ctrl_random_1` to `_4` of
each build, the impairment runs `impair_dc_iq`, `impair_ramp_stress` and
`impair_all` of both builds, the noiseless QPSK runs at the lowest symbol
rate of each build, the input-level runs (`ctrl_level_*`, `ctrl_gain_weak`),
the drawn acquisition channels at 6 dB that miss the lock target or pass near
it (`ctrl_acquire_drawn_*`), a fade past the gain hold
(`ctrl_fade_eq_relock_s12`) and a level step that the gains take as a fade
(`ctrl_level_hold_m30_8psk`), and the resets inside APB transfers
(`ctrl_reset_access*`). Longer
measurements, the sweeps around a fixed case, the second sign or length of a
new check, the level step judged once the gains have settled
(`ctrl_gain_step`), and the runs at the lowest rate with data fields of 256
symbols (`ctrl_rate_*_k5_*_d256_noiseless`, `ctrl_dropout_*_d256`) and with
8PSK are in the long lists, to keep CI within its two-core budget.

On a clean clone of this release (f20c480), with an empty HOME, `.ci/run`
passed pinned to two cores (`taskset -c 0,1`) in 2,812 s against the budget
of an hour, while a second clean clone ran it pinned to the other six cores
(`taskset -c 2-7`), where it passed in 1,337 s, both beside other simulations
on those six cores. The top-level benches compile
every generated C++ file over 4 MB at `-O0` (the test program's initial
block, about 8 MB), with the same run logs.

### Evaluation order

A result that depends on the order in which the simulator runs the processes of
one time step would not hold in silicon. Every unit testbench and both top-level
testbenches were therefore also built with two Verilator options outside CI, and
their CI lists (`runs`, and `runs_ctrl` at the top level) were run with each.
`-fno-inline` keeps every module instance as a scope of its own, so the
processes of different instances, initial blocks at time 0 among them, run in
another order than in the flattened default build. `-fno-gate` keeps the
intermediate assignments that the gate optimizer would substitute into their
readers, so the combinational logic is ordered as another graph. In small cases
with two processes writing one variable in the same time step, only
`-fno-inline` changed the result. The other options tried (`-fno-gate`,
`-fno-split`, `-fno-reorder`, `-fno-table`, `-fno-dfg`, `-fno-life`,
`-fno-localize`, `-fno-combine`, `-fno-dedup`, `-fno-subst`, `-fno-merge-cond`,
`-fno-const` and `--threads 2`) kept the default order, so no second option is
known to reorder processes. The `-fno-inline` build also holds other
variables than the default build, and with the same `+verilator+seed` it gave
the equalizer's event register another random initial value, so a result that
depends on state from before the reset can show as well.

Two testbench faults were found this way and fixed. The synchronizer testbench
set its idle inputs in an initial block of their own while the test process set
the derotator step at the same time, and with `-fno-inline` the initial block
ran second and cleared the step (`sync/freq_step`). The equalizer testbench
summed its events from the first clock, when the event register still held its
random initial value (12 `eq` runs). The RTL was read for the same patterns. In
every `always_ff` block of `rtl/` the blocking assignments go to variables
declared in that block, every function is automatic, and the RTL has no
`always @`, no DPI call and no initial block other than parameter checks and
the simulation-only check flag of the RAM wrapper.

The table gives the runs passed, failed and listed as known failures (which
fail in the default build too) on the final tree. The builds were made with
`VERILATOR_EXTRA=<option> VERILATOR_JOBS=2 RUN_JOBS=2 TOP_JOBS=2 make -k
BUILD=build/opt/<name> test-units test-top-gateway test-top-telemetry`, and the
`-fno-inline` row of `eq` again with `make test-eq` after its fix.

| bench | `-fno-inline` | `-fno-gate` |
|---|---|---|
| `dv/unit/carrier` | 36 passed, 0 failed, 1 known | 36 passed, 0 failed, 1 known |
| `dv/unit/commit` | 12 passed, 0 failed | 12 passed, 0 failed |
| `dv/unit/compact` | 10 passed, 0 failed | 10 passed, 0 failed |
| `dv/unit/decim` | 11 passed, 0 failed | 11 passed, 0 failed |
| `dv/unit/demap` | 14 passed, 0 failed | 14 passed, 0 failed |
| `dv/unit/eq` | 19 passed, 0 failed | 19 passed, 0 failed |
| `dv/unit/frontend` | 16 passed, 0 failed | 16 passed, 0 failed |
| `dv/unit/ictl` | 8 passed, 0 failed | 8 passed, 0 failed |
| `dv/unit/interp` | 10 passed, 0 failed | 10 passed, 0 failed |
| `dv/unit/loop` | 18 passed, 0 failed, 3 known | 18 passed, 0 failed, 3 known |
| `dv/unit/obuf` | 22 passed, 0 failed | 22 passed, 0 failed |
| `dv/unit/ram` | 1 passed, 0 failed | 1 passed, 0 failed |
| `dv/unit/ram_model` | 2 passed, 0 failed | 2 passed, 0 failed |
| `dv/unit/regs` | 2 passed, 0 failed | 2 passed, 0 failed |
| `dv/unit/sync` | 53 passed, 0 failed | 53 passed, 0 failed |
| `dv/unit/ted` | 2 passed, 0 failed | 2 passed, 0 failed |
| `dv/unit/track` | 20 passed, 0 failed | 20 passed, 0 failed |
| `dv/top/gateway` | 69 passed, 0 failed, 2 known | 69 passed, 0 failed, 2 known |
| `dv/top/telemetry` | 58 passed, 0 failed, 1 known | 58 passed, 0 failed, 1 known |

The printed output of every run, apart from its run time, was also compared
between the two option builds, and with the default build for both top-level
benches and the `decim`, `eq`, `frontend` and `sync` benches. It is the same
everywhere except in 10 `frontend` runs built with `-fno-inline`, which print
other figures and pass (known issues). The other unit benches were not run in
the default build for this comparison.

## Repository

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists `gateway.f` and `telemetry.f` |
| `doc/` | specification (`architecture.rst` with the unit chapters), interface and register map (`interface.rst`), design review (`design_review.rst`), test plan (`test_plan.rst`) |
| `dv/unit/` | unit testbenches |
| `dv/top/` | top-level testbenches of both builds |
| `dv/model/` | C reference model over DPI: channel, frame builder, bit-exact units, floating-point receiver |
| `dv/formal/` | SymbiYosys tasks and their Verilator benches |
| `dv/coverage/` | covergroups bound into the RTL, coverage exclusions with their reasons, and the report script |
| `dv/mutants/` | mutant table, waivers, equivalence list and the scripts that draw and run it |
| `scripts/` | generators of the constant tables (Farrow branches, halfbands, phasors, reciprocals) and the timing-loop analysis |
| `sw/` | register header |
| `syn/` | elaboration script, synthesis config, SDC, timing script and report summary |

## Measured results

Each figure below was printed by the run named, through the make target named.
Targets are those of the requirements. The `make test` figures come from the
final tree of this release; the others say when they were measured. The
average detector form became the reset form late in this release. The
timing rows, `acquire`, the `ctrl_rate_*` runs and the detector-form rows were
measured again with it, and the other top-level figures were measured with the
sum form and have not been measured again.

| figure | target | measured | make target (run) |
|---|---|---|---|
| noiseless MER after lock, 32APSK, roll-off 0.10, 200 ppm, gateway with the equalizer, timing loop programmed from the roll-off and the B_L*T table of the timing chapter (5e-4) | at least 38 dB | 40.80 dB over the whole frames of a 4-frame window from the 11th frame on (3 frames of 2,208 symbols), and 39.56 to 42.75 dB in six later 4-frame windows, so every 16 consecutive frames of these windows measure at least 39.56 dB, and 16 frames is the window over which the target is judged (front-end chapter, Loop noise and the noiseless MER); single frames go down to 37.06 dB (`eq_mer` with `+mer_windows=6`, run by hand) | `make test` (`gateway/eq_mer`) |
| RMS timing error after lock, whole chain, QPSK, 20 dB, B_L*T 1e-3, against the channel's true delay, its mean included | at most 1% of T | 0.364% of T with a mean of 0.006% of T (`telemetry/timing`), 0.368% of T with a mean of -0.025% of T (`gateway/timing`, long list) | `make test` (`telemetry/timing`), `make test-long` (`gateway/timing`) |
| same at other rates and decimations | at most 1% of T | 0.390% (2.4 Gbaud, `gateway/ctrl_rate_2g4`), 0.391% (1.2 Gbaud, decimation 2, `gateway/ctrl_rate_1g2_k1`), 0.359% (600 Mbaud, `telemetry/ctrl_rate_600m_k0`), 0.397% (150 Mbaud, decimation 4, `telemetry/ctrl_rate_150m_k2`), 0.243% (37.5 Mbaud, decimation 32, noiseless, `gateway/ctrl_rate_37m5_k5_qpsk_noiseless`) and 0.270% (9.375 Mbaud, decimation 32, noiseless, `telemetry/ctrl_rate_9m375_k5_qpsk_noiseless`), with means from -0.112% to 0.163% of T | `make test` (the runs named), `make test-long` (the two noiseless runs at decimation 32) |
| uncoded QPSK BER against theory at 2 and 6 dB | within 0.2 dB | -0.050 and 0.045 dB (telemetry), -0.011 and 0.023 dB (gateway) | `make test` (`ber_short`) |
| uncoded QPSK BER against theory, 1 to 8 dB, 10^6 symbols per point, 32-symbol unique word, no pilots | within 0.2 dB | gateway 0.130, 0.091, 0.057, 0.065, 0.040, 0.040, 0.032 and 0.034 dB at 1 to 8 dB; telemetry 0.094, 0.069, 0.039, 0.052, 0.028, 0.031, 0.018 and 0.034 dB; 489 frames a point, none lost or unmatched; `dr9_long` (1 dB alone) 0.130 dB (gateway) and 0.094 dB (telemetry); on 84872ed | `make test-long` (`ber_sweep`, `dr9_long`) |
| uncoded QPSK BER against theory at 1 dB in lock, 80,000 symbols, unique word of 16, 32 and 64 symbols, no frame lost | within 0.2 dB | 0.120, 0.045 and 0.096 dB (telemetry); 0.136, 0.079 and 0.118 dB (gateway) | `make test` (`dr9_uw16`), `make test-long` (`dr9_uw32`, `dr9_uw64`) |
| same with a 64-symbol unique word over 10^6 symbols, no frame lost or unmatched | within 0.2 dB | 0.080 dB (telemetry), 0.094 dB (gateway), 489 frames each, none lost or unmatched, on 84872ed | `make test-long` (`dr9_uw64_long`) |
| same with a 16-symbol unique word over 10^6 symbols, no frame lost or unmatched | within 0.2 dB | 0.137 dB (telemetry), 0.186 dB (gateway), 489 frames each, none lost or unmatched and no header failure, on 84872ed | `make test-long` (`dr9_uw16_long`) |
| timing and carrier lock from 200 ppm and 1% carrier offset at 6 dB, pilots every 1,024, `FLL_GAIN` pull_shift 5 and track_shift 8, `FLL_LIMIT` 606 | within 20,000 symbols | timing lock at 1,790 and carrier lock at 12,292 symbols (telemetry), 7,211 and 11,772 symbols (gateway) in `acquire`; over the 221 acquisition channels of each build (160 drawn from the stated ranges of 2.4 to 3.2 samples per symbol, roll-off 0.20 to 0.35 and both signs of both offsets, the 16 corners of the ranges with two noise seeds each, and pinned ones), timing lock at 1,350 to 5,212 symbols (telemetry) and 5,399 to 13,743 symbols (gateway), carrier lock at 8,728 to 18,824 symbols (telemetry) and 9,048 to 19,124 symbols (gateway), met on every channel; three gateway channels then abort a frame after lock (known issues) | `make test` (`acquire`, `ctrl_acquire_s24_mp`, `ctrl_acquire_drawn_*`), `make acquire-sweep` (every channel of the CI and long lists) |
| FLL pull-in from +2% and -2% of the symbol rate, 20 dB | none stated | carrier lock at 18,650 and 18,650 symbols (telemetry), 20,170 and 20,170 symbols (gateway) | `make test` (`pullin_pos`, `pullin_neg`) |
| noiseless MER after lock with a DC offset of 5% of full scale, IQ imbalance of 1 dB and 5 degrees, 200 ppm, roll-off 0.10 (gateway 32APSK, telemetry 8PSK) | none stated (no MER is specified at these converter limits) | 40.09 dB (gateway, B_L*T 5e-4), 40.22 dB (telemetry, 1e-3) over the run's window; over 16 frames, as low as 36.64 dB (gateway) and 36.05 dB (telemetry) in 4 of 16 runs with random carrier phase and signs (interface specification, Sample input, run by hand); with a 10 kHz/s ramp and an all-pass channel as well (0.3, the stated limit, in the gateway, and 0.05, beyond the stated limit of 0.02, in the telemetry build) 39.43 dB (gateway) and 38.46 dB (telemetry, `impair_all`); timing and carrier lock at 7,238 and 6,998 symbols (gateway), 1,797 and 6,598 symbols (telemetry) | `make test` (`impair_dc_iq`, `impair_all`) |
| same with a Doppler ramp of 10 kHz/s, register programmed and FLL alone, and a stress ramp of about 1e-9 of the symbol rate per symbol with the register | none stated | stress ramp 39.70 dB (gateway, B_L*T 5e-4), 40.48 dB (telemetry, 1e-3); the 10 kHz/s runs 40.32 and 40.32 dB (gateway), 41.59 and 41.59 dB (telemetry), measured in the sum form before the average became the reset form | `make test` (`impair_ramp_stress`), `make test-long` (`impair_ramp_reg`, `impair_ramp_fll`) |
| noiseless MER after lock at the lowest symbol rate, decimation 32, QPSK and 8PSK, frames of 2,048 data symbols | at least 38 dB (the requirements state 38 dB at 2.4 Gbaud) | QPSK 42.89 dB (gateway, 37.5 Mbaud) and 42.68 dB (telemetry, 9.375 Mbaud); 8PSK 44.53 dB and 42.77 dB measured in a bench copy before the MER report was added to the rate test | `make test-long` (`ctrl_rate_37m5_k5_qpsk_noiseless`, `ctrl_rate_9m375_k5_qpsk_noiseless`, the `_8psk_noiseless` runs) |
| same with data fields of 256 symbols | at least 38 dB | QPSK 37.79 dB (gateway, 37.5 Mbaud) and 37.34 dB (telemetry, 9.375 Mbaud), both misses; 8PSK 38.54 and 38.45 dB (long list, measured before the loop-programming change); telemetry QPSK at 37.5 Mbaud (decimation 16) 41.42 dB | `make test-long` (`ctrl_rate_37m5_k4_d256_qpsk_noiseless`, `ctrl_rate_*_k5_*_d256_noiseless`) |
| noiseless MER of 16 frames after a fade of 3,000 clocks with valid high, against the same frames of a reference pass without the fade | none stated (the run's bound is 1 dB) | 47.98 against 48.79 dB (gateway), 48.61 against 49.32 dB (telemetry) | `make test-long` (`fade`) |
| input level range without software: the weakest stated level (16 LSB RMS) from reset, and a step of -30 dB in mid-stream and back, Es/N0 20 dB | none stated (the interface specification states the range) | the two gains together +30.39 dB (gateway) and +30.38 dB (telemetry) from reset with clean frames (`ctrl_gain_weak`), and +30.29 dB after the step with clean frames once the gains have settled (`ctrl_gain_step`, both builds); lock and clean frames from reset at -30 and -20 dB and at full scale (`ctrl_level_m30_*`, `ctrl_level_m20_20db`, `ctrl_level_full_scale`); with every frame judged from the step on, clean frames after the step down and back in both builds, with the frames received while the level is loud closed as aborted on the step back (4 in the gateway, 3 in the telemetry build, `ctrl_level_step_m30`); a step of -30 dB in 8PSK at 20 dB, every frame judged from the step on, with the frames received during the fade hold and the in-band wind-up closed as aborted: no frame with bit errors and without the abort flag in `ctrl_level_hold_m30_8psk` (both builds), in 23 of the 24 random and roll-off variants of the two builds (long lists) and in four of the five `ctrl_level_step_m30_8psk_*` runs (gateway); gateway `ctrl_level_hold_m30_rand_s2` ends before the level is acquired and `_sps3p7` fails on a synchronizer model difference, both listed | `make test` (`gateway/ctrl_gain_weak`, `ctrl_level_m30_*`, `ctrl_level_m20_20db`, `ctrl_level_full_scale`, `ctrl_level_hold_m30_8psk`), `make test-long` (`telemetry/ctrl_gain_weak`, `ctrl_level_step_m30`, `ctrl_gain_step`, `ctrl_level_hold_*`, `ctrl_level_step_m30_8psk_*`) |
| frames after a silent fade of 32,000 to 42,000 clocks with valid high, past the gain hold, the signal back at the same level | every frame that starts 20,000 symbols after lock is regained present and clean (interface specification, AXI4-Stream masters) | every judged frame present and clean in `ctrl_fade_eq_relock_s12` (both builds), in the 11 fixed and 10 random runs of the long lists of both builds and in the three `ctrl_fade_relock_*` runs; behind one or two halfband stages in `ctrl_fade_hb2_uw42`, `ctrl_fade_hb1_uw33` (gateway) and `ctrl_fade_hb3_uw44` (telemetry), which failed before the equalizer's word-counted level rule and the synchronizer's header skip | `make test` (`ctrl_fade_eq_relock_s12`), `make test-long` (`ctrl_fade_eq_relock_*`, `ctrl_fade_relock_*`) |
| DR12 frame, 32APSK, N 2,047, P 1,024, unique word 64, MER of the last segments | at least 38 dB | 44.88 dB (last segments) | `make test` (`gateway/dr12`) |
| equalizer from centred taps, noiseless: group-delay channel at QPSK, two-path echo at 32APSK | none stated (runs' bounds 30 dB) | 45.73 dB and 34.26 dB | `make test` (`eq_gd_qpsk`, `eq_echo_32apsk`) |
| noiseless MER of the chain with the matched-filter sets of roll-off 0.05, 0.10, 0.35, QPSK, B_L*T 2e-4 at 0.05 and the table's 1e-3 at the others | none stated (budget 45 dB, runs' bound 38 dB) | 41.85, 43.02, 56.23 dB (telemetry); 41.26, 41.39, 50.69 dB (gateway) | `make test` (`mer_r05`, `mer_r10`, `mer_r35`) |
| measured B_L*T against 1e-2, 1e-3, 1e-4 programmed, 20 dB, sum detector form (`TED_CTRL.average` 0) | within 20% | telemetry +6%, +2%, +1%; gateway -13%, +4%, +7%; gateway at sps 4.8 +13%, telemetry at sps 3.2 +14% and at sps 4.8 +5% (this release); worst alignment -19% (gateway, delay 0.2 samples) measured on the previous release, the sum form bit-exact since | `make test-loop` and `make test-long` (`bl_*`, table in `doc/units/ted.rst`) |
| false search peaks on QPSK data without frames at Es/N0 1 dB, reset `search_thresh` (0xCC00), unique word of 16, 24 and 64 symbols | rare (the runs allow one in 500 searched words) | one in 1,120 searched words, none in 29,881, none in 29,881 | `make test` (`sync/false_peaks_uw16`, `_uw24`, `_uw64`) |
| rms timing error and measured B_L*T with the average detector form (`TED_CTRL.average` 1, the reset form), 20 dB | at most 1% of T, within 20% | telemetry rms 0.31%, 0.27%, 0.30% of T at 0, 100, 200 ppm, B_L*T +10%, +2%, +2% at 1e-2, 1e-3, 1e-4; gateway rms 0.34%, 0.26%, 0.30% of T, B_L*T -13%, +4%, +8%; with the per-vector count of the earlier average, telemetry rms 1.02%, 0.90%, 1.00% of T and B_L*T +25%, +9%, +26% | `make test-loop` (`jit_*_avg`, `bl_tm_20db_avg`, `bl_20db_avg`) and `make test-long` (`bl_*_avg`), table in `doc/units/ted.rst` |
| strobe count over 10^9 samples against samples / 2H | within one symbol | 0.32 symbols (not rerun on this release) | `make test-long` (`ictl/strobe_count_1e9`) |
| decimator alias rejection and passband ripple, 1 to 5 stages, both builds | at least 60 dB | 71.6 to 80.7 dB, ripple 0.0021 to 0.0056 dB | `make test-decim` (`tones`) |
| output stall of 256 beats at the highest beat rate, gateway 32APSK and telemetry soft stream 8PSK | no drop | no drop in `ctrl_stall_32apsk`, `ctrl_stall_soft_8psk`, `ctrl_stall_worst_32apsk` (25 frames of 320 beats), `ctrl_stall_p64_*` and the stalls that end as a frame reaches the buffer (`ctrl_stall_end_32apsk`, 28 frames of 257 beats, and `ctrl_stall_end_8psk`); in the unit testbench, with every stall ending at the first beat of a 320-beat frame, the level at that beat is 248 and 204 beats, and 568 and 524 of 640 with the frame reserved (`obuf/worst_gateway`, `_2g4`), telemetry 52 and 372 of 512 (`obuf/worst_telemetry`); longer stalls drop whole frames, counted equal to the frames missing | `make test` (`ctrl_stall_*`, `obuf/worst_*`) |
| capture of 4,096 final symbols armed at once and at a frame start | equal to the model's symbols | equal, one wait state per read, PSLVERR while filling | `make test` (`ctrl_capture`) |
| line, branch and bin coverage, unit CI runs | 90% each, every bin hit or listed | 98.9% lines (5,750 of 5,812), 96.4% branches (1,697 of 1,760), 199 of 225 bins present hit, 10 excluded | `make coverage` (unit benches) |
| line, branch and bin coverage, top-level CI runs of both builds | 90% each, every bin hit or listed | 98.1% lines (5,701 of 5,811), 95.5% branches (1,681 of 1,760), 198 of 258 bins hit, 10 excluded; 105 of the 106 runs that are not known failures (`gateway/ctrl_rate_37m5_k5_qpsk_noiseless` did not finish) | benches built with the options of `dv/scripts/coverage.sh`, runs one by one |
| line, branch and bin coverage, all CI runs merged | 90% each, every bin hit or listed | 99.0% lines (5,763 of 5,823), 96.7% branches (1,707 of 1,766), 233 of 258 bins hit, 10 excluded, 25 listed as missed, and the excluded `lock_loss_x_acquire` hit by a sample before the first reset (since masked), so the target is not met | `verilator_coverage` and `dv/coverage/report.py` on the merged databases |
| formal proofs | none stated | `rdm_ictl` placements equal to a one-sample-at-a-time NCO at 4 lanes, and its window sum without wrap at 4 lanes, proved by induction; `rdm_ted` loop filter without wrap at 4 and 16 lanes, compactor and commit sequencer proved by induction; output buffer bounded to 16, 14 and 22 clocks, with the level rule also for pad records, at 3 rows, where the row pointers wrap short of a power of two, to 14 clocks, and at 3 rows split 2 and 1 over two RAM banks to 14 clocks; commit progress bounded to 30 clocks; the in-lock commit environment reaches the switch, the `ted` strobe, `other` and done within 10 clocks (cover task `reach`) | `make formal` |
| formal proofs outside CI | none stated | `rdm_ictl` window sum at 16 lanes proved by induction; `rdm_ictl` placement at 16 lanes bounded to 7 clocks, the first two vectors after reset (1,852 s); commit in lock bounded to 10 clocks with the upstream latencies set to 0, which reaches the switch, the `ted` strobe and done (1,475 s); each run once on this release, the placement from a copy of the task file | `make formal-long` |
| mutants | every one killed, at most two waived | of 147 rows, 139 killed and 8 proved equivalent (M51 by the runner's generic eqy script, M03, M18, M74, M115 and M121 by their own eqy scripts, M59 and M122 by their own Yosys and ABC scripts), none waived and no survivor left; the whole table in the eight-core `.ci/run` of the final tree (`mutants: 147 passed, 0 failed`) | `make mutants` |

### Synthesis

`make synth` runs the OpenROAD flow's synthesis (slang front end, ASAP7, the
fakeram macros behind the RAM wrapper) and times the netlist with OpenSTA at the
slow corner (WC) on data pins before placement, at 2,778 ps with 50 ps of
uncertainty. A unit run gives 833 ps of the cycle to each of its ports. The
gateway is synthesized unit by unit by `syn/synth.sh`. A unit too large for one
run is taken with some of its parts blackboxed, and each part is synthesized once
alone. These are `rdm_mfilt` (its lane `rdm_mfilt_lane`), `rdm_carrier`
(`rdm_carrier_ff`, `rdm_carrier_fll`, `rdm_carrier_track`), `rdm_carrier_track`
(its rotator `rdm_carrier_track_rot`), `rdm_eq` (`rdm_eq_filter`,
`rdm_eq_update`, `rdm_eq_error`, `rdm_eq_uw`), `rdm_eq_filter` (its 8 symbol
filters `rdm_eq_filter_sym`), `rdm_eq_update` (its 16 tap updates
`rdm_eq_update_tap`), `rdm_demap` (`rdm_demap_side`, `rdm_demap_mer`,
`rdm_demap_llr`), `rdm_demap_llr` (its 8 metrics `rdm_demap_metric`) and
`rdm_demap_sync`. `SYNTH_UNITS` limits a gateway run to the units it names,
each with its parts (`make synth-gateway SYNTH_UNITS="rdm_eq rdm_demap"`). The
synchronizer keeps every part in place but its correlator
(`rdm_demap_sync_corr`) and coherent check (`rdm_demap_sync_coh`), so the paths
between its other parts are timed as they are. Paths into and out of a
blackboxed part are not timed in the run of its parent.

The tree column names the main commit of each run. Rows marked "earlier" were
not rerun on this release and come from the RTL at the start of this
integration or from the release before it, so the later changes to those units
are not in them.

| unit (gateway parameters) | tree | cells | area um2 | RAM macros | worst slack ps | worst path |
|---|---|---|---|---|---|---|
| `rdm_mfilt`, 16 lanes, from its parts | lanes 759ba13, shared logic 358bfcb | 883,236 | 115,223 | 0 | +908 | lane: port `i_coef` to `prod_re_2_r` |
| `rdm_mfilt_lane`, coefficients at their tap widths | 759ba13 | 45,589 | 6,123 | 0 | +908 | port `i_coef` to `prod_re_2_r` |
| `rdm_interp` | earlier | 645,717 | 76,586 | 0 | +1,310 | |
| `rdm_carrier_ff` | 67286ad, before the later reference changes | 451,451 | 73,734 | 6 | +857 | input tags to the tag stage (`u_tag/s1_z_re_r`) |
| `rdm_carrier_track`, its two rotators blackboxed | 3de1df8 | 298,556 | 36,509 | 0 | +244 | configuration to the phase accumulator (`theta_r`) |
| `rdm_demap_sync_corr` | 759ba13 | 199,706 | 24,740 | 0 | +750 | port `i_uw_len` to the count of inverted taps `flips_re4_r` |
| `rdm_demap_sync_coh` (with `rdm_demap_sync_hdr`) | 358bfcb | 224,043 | 26,983 | 0 | +431 | port `i_dec_code` to `u_hdr/u_refine/group1_im_r` |
| `rdm_decim` | 84872ed | 190,631 | 23,571 | 0 | +1,296 | port `i_vec` to `g_stage[1].u_stage/pre_im_1_r` |
| `rdm_front` | 358bfcb | 269,496 | 30,350 | 0 | +727 | port to port, `i_cfg` to `o_stat`; +840 inside, to `u_dc_acc_im/acc_r` |
| `rdm_mfilt` shared logic, lanes blackboxed | 358bfcb | 153,812 | 17,249 | 0 | +1,100 | configuration to the in-band gain accumulator `u_agc/acc_r` |
| `rdm_carrier` own logic, its three parts blackboxed | 358bfcb | 3 | 0.3 | 0 | no timed path | wiring and three gates |
| `rdm_derot` | 84872ed | 226,685 | 26,443 | 0 | +1,010 | port `i_rescale_shift` to `ramp_r` |
| `rdm_ted` | f480f97 | 139,656 | 17,451 | 0 | +220 | configuration to `o_corr`; stage 5 `psum5_r` +1,203 and `err5_r` +1,484, the average's scale `scale4_r` +1,791 |
| `rdm_carrier_track_rot` | 84872ed | 111,423 | 12,153 | 0 | +999 | port `i_angle` to `cos_r1` |
| `rdm_demap_sync`, all parts but the two above in place | 358bfcb | 68,535 | 25,348 | 11 | +238 | port to port, frame configuration to `o_arm`; +335 inside, `i_dropout` to `u_out/u_tag/o_cut` |
| `rdm_eq_filter`, from its parts | 005320f | 1,743,080 | 192,464.7 | 0 | +963.9 | symbol filter: port `i_taps` to the product `ri_r` |
| `rdm_eq_filter_sym`, one of 8 | 005320f | 217,863 | 24,055.6 | 0 | +963.9 | port `i_taps` to the product `ri_r` |
| `rdm_eq_filter` own logic, symbol filters blackboxed | 058419f | 176 | 19.9 | 0 | +1,712.8 | register to port, `o_valid` to `o_sat`; +1,853.0 inside, `i_valid` to `valid_r` |
| `rdm_eq_update`, from its parts | 005320f, own logic 058419f | 1,533,647 | 172,112.2 | 0 | +774.4 | own logic: port to port, `i_tap_sel` to `o_tap` |
| `rdm_eq_update_tap`, one of 16 | 005320f | 91,776 | 10,075.3 | 0 | +1,043.5 | port `i_points` to the product `rr_r` |
| `rdm_eq_update` own logic, tap updates blackboxed | 058419f | 65,231 | 10,907.4 | 0 | +774.4 | port to port, `i_tap_sel` to `o_tap`; +1,479.8 inside, `i_valid` to the next-error register |
| `rdm_demap`, from its parts | 058419f | 902,082 | 103,485.8 | 0 | +823.9 | own logic: port `i_cfg` to `g_slicer[0].u_slicer/radii_r` |
| `rdm_demap` own logic with its 8 slicers, side paths, MER estimator and LLR unit blackboxed | 058419f | 183,977 | 20,223.9 | 0 | +823.9 | port `i_cfg` to `g_slicer[0].u_slicer/radii_r` |
| `rdm_demap_llr`, from its parts | 058419f | 604,513 | 69,192.1 | 0 | +829.6 | own logic: port `i_ring1` to `radii_r` |
| `rdm_demap_llr` own logic, metrics blackboxed | 058419f | 107,929 | 13,112.1 | 0 | +829.6 | port `i_ring1` to `radii_r` |
| `rdm_demap_metric`, one of 8 | 058419f | 62,073 | 7,010.0 | 0 | +1,485.1 | port `i_sym` to `x_r1` |
| `rdm_demap_mer` | 058419f | 100,262 | 11,464.5 | 0 | +969.2 | port `i_data` to `cur_r1` |
| `rdm_demap_side` | 058419f | 13,330 | 2,605.3 | 0 | +1,151.8 | port `i_llr_sat` to the `o_llr_sat` register |
| `rdm_eq_error` | 84872ed | 353,331 | 42,271 | 0 | +188 | port `i_phasor` to `rot_b_r`; port to port `i_dd` to `o_err` +561 |
| `rdm_eq` own logic, with its control and phasor, four parts blackboxed | 3de1df8 | 8,342 | 1,482 | 0 | +1,262 | track phase to the phasor |
| `rdm_eq_uw` | 3de1df8 | 36,998 | 4,515 | 0 | +1,373 | frame configuration to the unique-word selection |
| `rdm_carrier_fll` | 358bfcb | 53,662 | 6,168 | 0 | +1,165 | configuration to `leave_sum_r` |
| `rdm_ictl` | ef372bd | 40,228 | 4,579 | 0 | +487 | port `i_corr` to the window sum `o_wsum`; +805 register to register (`dist_r` to `o_mu`); `i_switch` only to its request register, +1,853 |
| `rdm_regs`, with capture | 693759a | 31,161 | 9,642 | 2 | +1,034 | port to port, PENABLE to PSLVERR; +1,128 inside, `i_psel` to the counters |
| `rdm_compact` | 84872ed | 12,900 | 1,692 | 0 | +1,458 | port `i_count` to `pend_pt_r` |
| `rdm_obuf` (LLR width, `syn/synth.sh gateway OUT rdm_obuf DATA_W=240`), 256 and 64 rows in two banks | 84872ed | 17,034 | 10,900 | 4 | +545 | port `i_info` to `walk_r` |
| `rdm_obuf_layout` | 358bfcb | 1,923 | 284 | 0 | +772 | port to port, `i_frame_id` to `o_layout`; +1,305 inside, `i_tags` to `table_r` |
| `rdm_commit` | ef372bd | 10,561 | 1,158 | 0 | +593 | port to port, `i_next_sym` through the target search to `o_ictl_switch`; +850 inside, on the samples-left multiply |
| `rdm_dropout` | 84872ed | 252 | 33 | 0 | +1,625 | port `i_limit` to `armed_r` |

Trees 84872ed, 693759a and ef372bd hold the final RTL of the units run on them,
except `rdm_carrier_fll`, which later took the confirmed flag, the settle
count and the recheck of the carrier chapter, and `rdm_carrier` own logic,
which took the abort marks of frames started before confirmation. With its two rotators, `rdm_carrier_track` comes to about
521,400 cells and 60,800 um2. `rdm_eq` comes to about 3,675,400 cells and
412,800 um2 from the rows above, which are of four trees. `rdm_carrier_ff` and
`rdm_interp` were not rerun. The telemetry
build whole was not run. `rdm_front` grew from 160,239 cells (earlier) to
269,496, mostly in its own logic and the AGC rather than the loop gear (581
cells). Every unit run meets timing at the slow corner before placement.

The equalizer and demapper rows were run one at a time, each as
`syn/synth.sh gateway OUT PART` with the blackboxes that `make synth-gateway`
gives it, on a machine shared with other work. Run time is the wall time of
that command and peak memory the largest resident set of its processes, both
from `/usr/bin/time -v`. `make synth-gateway SYNTH_UNITS="rdm_eq_filter
rdm_eq_update rdm_demap"` on 504760a then took the same nine runs in 1,297 s,
gave the same cells, area and slack, and printed the four totals of the table.
The resident memory of all its processes together, sampled every 10 s, peaked
at 3.2 GB. Before these parts, `rdm_eq_filter` as one flat module was stopped
for lack of memory after 38 minutes at 10.5 GB and `rdm_demap` after 20
minutes in technology mapping at 5.2 GB.

| part | run time min:s | peak memory GB |
|---|---|---|
| `rdm_eq_filter_sym` | 4:03 | 2.57 |
| `rdm_eq_filter` own logic | 0:17 | 0.18 |
| `rdm_eq_update_tap` | 1:34 | 1.02 |
| `rdm_eq_update` own logic | 0:53 | 0.35 |
| `rdm_demap_metric` | 2:11 | 0.81 |
| `rdm_demap_side` | 0:22 | 0.19 |
| `rdm_demap_mer` | 2:41 | 1.56 |
| `rdm_demap_llr` own logic | 3:59 | 2.32 |
| `rdm_demap` own logic | 5:41 | 0.92 |

The matched-filter lane and the correlator were run the same way, one run at a
time, before and after each change of the Area section. The operator mapping
is the flow's default (Kogge-Stone carry chains, no Booth recoding),
`-booth` (Booth multipliers and Brent-Kung carry chains, as `syn/config.mk` now
sets for these two parts), `-booth` with the Kogge-Stone map given back
(`-extra-map` of `lcu_kogge_stone.v`), Brent-Kung alone, or the flow's wrapped
operators (`SYNTH_WRAPPED_OPERATORS=1`). Slack is the worst at WC before
placement.

| part | tree | operator mapping | cells | area um2 | worst slack ps | run time min:s | peak memory GB |
|---|---|---|---|---|---|---|---|
| `rdm_mfilt_lane` | bb4f8ca | default | 99,580 | 11,524.4 | +1,008.4 | 2:03 | 1.10 |
| `rdm_mfilt_lane` | a6efa12 | default | 72,100 | 8,608.8 | +956.7 | 1:59 | 1.24 |
| `rdm_mfilt_lane` | a6efa12 | `-booth`, Kogge-Stone | 69,913 | 8,290.4 | +946.5 | 1:25 | 1.02 |
| `rdm_mfilt_lane` | a6efa12 | Brent-Kung, no Booth | 56,280 | 7,252.7 | +906.5 | 1:31 | 1.09 |
| `rdm_mfilt_lane` | a6efa12 | wrapped operators | 54,783 | 7,298.9 | +902.1 | 4:20 | 0.32 |
| `rdm_mfilt_lane` | 759ba13 | `-booth` | 45,589 | 6,123.4 | +908.2 | 1:42 | 0.87 |
| `rdm_demap_sync_corr` | bb4f8ca | default | 342,805 | 38,715.8 | +930.4 | 11:11 | 5.33 |
| `rdm_demap_sync_corr` | b4b6034 | default | 252,439 | 30,262.5 | +801.6 | 7:04 | 4.99 |
| `rdm_demap_sync_corr` | b4b6034 | `-booth` | 208,972 | 26,291.1 | +794.5 | 4:11 | 4.02 |
| `rdm_demap_sync_corr` | 759ba13 | `-booth` | 199,706 | 24,739.7 | +749.8 | 5:38 | 4.07 |
| `rdm_demap_sync_corr` | 759ba13 | wrapped operators | 179,443 | 24,358.6 | -38,084.8, 10,171 endpoints failing | 11:59 | 0.71 |

The wrapped-operator runs wrapped adders only (10 in the lane, 32 in the
correlator) and no multiplier, so the Booth choice of that script did not
apply to the products. In the correlator run, `i_en` reaches 10,170 register
enables through one unbuffered inverter, which its mapping step leaves in
place, so its slack is that of the unbuffered net and says nothing about the
logic. The 1.5% of area it saves against `-booth` was not pursued. Inside the lane
on 759ba13, the two tap-sum stages have +1,619 and +1,838 ps of slack
(OpenSTA on the run's netlist, a query outside the make targets).

### Area

The three largest blocks were broken down from the hierarchical statistics of
their `make synth` runs and from Yosys's operator counts after coarse
synthesis (`synth -run :fine`) on the same tree. The matched-filter lane and
the correlator were broken down again from their runs on bb4f8ca. The flow's
default mapping, under which every other row of the Synthesis table was taken,
builds multipliers without Booth recoding (Yosys runs its `booth` pass only
when asked, and the logs of those runs hold none) and every carry chain as a
Kogge-Stone prefix adder.

| block | what dominates | what the arithmetic does not need |
|---|---|---|
| `rdm_mfilt_lane`, one of 16 lanes (99,580 cells and 11,524 um2 on bb4f8ca, 45,589 and 6,123 on 759ba13) | On bb4f8ca, the 50 signed multipliers of 13 by 10 to 15 bits and the 48 pair adders made 76,806 cells, and the two tap-sum trees 22,774, of which 1,614 were flops, because every one of their five adder levels was registered. Flops were 3,496 cells and 11% of the area. | The coefficients have the width of their taps (10 to 15 bits, 292 bits instead of 400), which the register file enforces, and that saved 32.8% of the cells and 31.5% of the area (84872ed against 693759a). The products are now summed in two stages, over groups of seven and then over the four group sums, and the sum waits three clocks, so the lane keeps its seven clocks in the timing loop's budget. That leaves 2,399 flops and gives 72,100 cells. Booth multipliers with Brent-Kung carry chains (`-booth` in `syn/config.mk`) then give 45,589 cells and 6,123 um2, 54% fewer cells and 47% less area than bb4f8ca, at +908 ps. The same coefficient multiplies both rails, so its Booth digits could be formed once per tap instead of once per multiplier. That was not tried. |
| `rdm_carrier_ff` (451,451 cells, 73,734 um2) | the 16 rotation CORDICs: 194,872 cells, 23,276 um2 (41% of the standard-cell area) and 14,672 flops, 917 a CORDIC | Each CORDIC registers x, y and the angle after every one of its 14 iterations, although an iteration is one 22-bit add and a mux. Two iterations a stage would halve those flops and shorten the sideband delay lines with the same arithmetic. The 22-bit working width is also above what the 12-bit output needs, but narrowing it changes the rounding. |
| `rdm_demap_sync_corr` (342,805 cells and 38,716 um2 on bb4f8ca, 199,706 and 24,740 on 759ba13) | On bb4f8ca, the three tap trees (real, imaginary, magnitude) of 8 offsets x 63 taps at 18 bits, with an 18-bit negation ahead of each real and imaginary term, and 14,828 flops (14% of the area), most of them the first tree stage and the 72-point product window. The 32 multipliers are a small share. | Each negated term is now the inverse of its 12-bit rail, which is one less, and the count of inverted live taps is added once. The terms keep 12 bits and the trees are 15, 17 and 18 bits wide. The first stage sums eight taps instead of four, which halves its registers at the same stage count (10,472 flops in all, from 14,828). With `-booth` this comes to 199,706 cells and 24,740 um2, 41.7% fewer cells and 36.1% less area, at +750 ps. Still open: the 8 magnitude sums cover overlapping windows of the same values, so prefix sums of the window and a selection by `uw_len` could replace most of the eight trees. That was not tried. |

The matched-filter and correlator changes are made. The carrier change is not,
and it is listed in the known issues with the two ideas left open above.

### Layout

`make pnr` takes each block through the OpenROAD flow with the configuration
and SDC of synthesis: the 2,778 ps clock with 50 ps of uncertainty, and separate
maximum (833 ps) and minimum (20 ps) input and output delays on every port. The
port delays are taken from the clock at one of the block's own registers
(`-reference_pin`), because the register on the far side of a port is a
neighbour on the same clock tree. Before clock tree synthesis that pin is at the
ideal edge. After it, a port path starts and ends with the insertion delay of
the registers behind it at each corner, and the 20 ps minimum stands for the
neighbour's clock-to-output alone. The flow places the fakeram macros, repairs
setup at the WC corner and hold at the BC corner, and routes. The telemetry
build is taken whole. The gateway is taken unit by unit, because the gateway and
its largest units are far above what can be routed in the memory available here
(about 60,000 ASAP7 cells take 18 GB to route). A unit that cannot be routed is
taken through detailed placement only and timed there with placement parasitics
(`PNR_PLACE` in the Makefile). `syn/pnr_summary.py` reads the flow's logs and
reports into the table below. It fails a row that has not reached its stage,
lacks a corner figure, or has a router DRC violation or a negative setup or
hold slack at either corner. After layout the routed netlist of `rdm_commit` is
simulated in Icarus from unknown register state with the platform's cell models
(`syn/rdm_gls_commit_tb.sv`), and every output must be known from the first
clock after reset on.

Each row below is one run of `syn/pnr.sh` as `make pnr` calls it. The rows of
`rdm_dropout`, `rdm_commit`, `rdm_demap_sync_search` and `rdm_ictl` were run with
port delays taken from the ideal edge. The RTL of `rdm_dropout`,
`rdm_demap_sync_search`, `rdm_compact` and `rdm_ictl` is the same on the final
tree as in the tree of its run. `rdm_commit` took a skew of its target and a
switch request one clock ahead after its run, so its row is of the earlier RTL.

| block | tree | stage reached | cells | area um2 | utilization | setup WNS at WC ps | setup TNS at WC ps | hold WNS at BC ps | router DRC | run time min | peak memory GB |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `rdm_dropout` | 2c5d469 | routed | 355 | 37 | 0.46 | +1,579.8 | 0 | +4.7 | 0 | 9.3 | 1.15 |
| `rdm_commit` | 67286ad | routed | 10,777 | 1,103 | 0.44 | +505.8 | 0 | +2.4 | 0 | 113.8 | 2.92 |
| `rdm_demap_sync_search` | 3de1df8 | routed | 3,584 | 335 | 0.54 | +189.0 | 0 | +0.3 | 0 | 30.1 | 1.59 |
| `rdm_compact` | 2e1a526 | global routing; detailed routing stopped in its second iteration | 14,511 | 1,831 | 0.44 | +755.8 (worst of both corners) | 0 | +0.09 (worst of both corners) | 3,744 after the first iteration | over 104 | 4.5 |
| `rdm_ictl` | ef372bd | detailed placement | 40,842 | 4,574 | 0.40 | +182.4 | 0 | -25.2 | not reached | 45.9 | 1.19 |
| telemetry build whole | 2c5d469 | synthesis, stopped in technology mapping | not reached | | | | | | | 9 (processor) | 3.9 |

Cells, area and utilization are those of the flow's final report, and peak
memory is that of its largest step. The other rows of `PNR_ROUTE` and
`PNR_PLACE` were not run.

With port delays taken from the ideal edge, clock tree synthesis of
`rdm_compact` found 766 endpoints that missed hold by about 150 ps, and the
repair stopped at the flow's buffer limit. With the present SDC it found 530
endpoints, the first registers behind the input ports, short by at most 54 ps,
and repaired them with 757 hold buffers (3.1% of the area). Global routing left
no setup or hold violation. Detailed routing was stopped after 80 minutes in its
second iteration, so the block has no routed row.

In `rdm_ictl` setup meets the clock after detailed placement. The commit
sequencer presents its switch request one clock ahead and the controller
registers it, and a coast during a dropout takes tau from its own unsplit
prefix, so neither `i_switch` nor `i_dropout` reaches the placement logic and
the switch instant is unchanged. Hold at BC fails by 25.2 ps at placement on
paths from ports into registers (`i_cfg` to `cfg_step_r`), before the flow
repairs hold in its clock tree step.

The routed `rdm_commit` leaves reset with every output known in the Icarus
check from X (`make pnr-gls`, `TEST PASSED`). The gateway `reset` and `qpsk`
runs passed with the synthesized `rdm_compact` in place of its RTL, converted to
generic gates and wrapped with the RTL's typed ports by hand, outside any make
target. Run times are those of a machine loaded far beyond its cores by other
work, so they are several times what the flow needs alone.

## Known issues

Each line is a feature not built yet, a failing run, a missed target or a
weakness found by a test or by reading, with its reason. Failing runs are listed
in `dv/known_failures.txt` so that they are reported without failing CI.

Not built or not run:
- `make pnr` is not complete, so the target fails. Of the gateway units it
  names, only `rdm_dropout`, `rdm_commit` (earlier RTL) and
  `rdm_demap_sync_search` are routed, all with port delays from the ideal edge.
  `rdm_compact` meets setup and hold after global routing with the present SDC,
  but its detailed routing did not finish here. `rdm_ictl` meets setup after
  placement and has not been taken further. `rdm_regs`, `rdm_obuf`,
  `rdm_demap_sync_fly`, `rdm_demap_sync_out` and the `PNR_PLACE` units were not
  run on this release. A `PNR_PLACE` row is judged on hold at placement, before
  the flow repairs hold, so it fails at its ports whatever the SDC. `syn/pnr.sh`
  takes `rdm_obuf` at its default `DATA_W` of 256, not the 240 of the gateway.
  The telemetry build whole was started twice; the second run was still in
  Yosys's technology mapping after more than two hours, at 7.3 GB, so it has no
  cell count. No top-level test on a synthesized netlist is part of
  `make pnr`, and the gate-level check from X covers `rdm_commit` only.
- `make synth` was not run as one command on this release. The equalizer's
  filter and update and the demapper were taken by `make synth-gateway` with
  `SYNTH_UNITS`, and `rdm_eq_error`, `rdm_eq_uw` and `rdm_eq` own logic were
  not rerun with them. Not synthesized on the final RTL: `rdm_carrier_ff`, `rdm_interp`,
  `rdm_carrier_fll` and `rdm_carrier` own logic with the confirmed flag,
  settle count and recheck, and the telemetry build whole.
- `make pnr` takes `rdm_demap` whole through placement (`PNR_PLACE`), although
  the unit whole did not finish synthesis here and its parts come to about
  902,000 cells. The layout list was not changed to its parts, and no layout
  of them was run.
- Long runs: on the final tree only the long runs that the equalizer, level
  and FLL changes of this release touch were run (`fade`, the
  `ctrl_fade_eq_relock_*`, `ctrl_fade_relock_*`, `ctrl_level_hold_*` and
  `ctrl_level_step_m30*` runs, `ctrl_gain_step`, `ctrl_fade_silent_long`,
  `ctrl_fade_noisy_10db_40k_s1` and `ctrl_random_14` of both builds, and the
  telemetry noiseless run at 9.375 Mbaud). The rest of the long lists but
  the BER sweep, the `dr9_*_long` runs and `timing_long`, the drawn
  acquisition sweep among them, ran on the tree before the last two
  changes (the equalizer's settle count of 256 clocks, since replaced by a count of 1,024 words, and
  the front end's DC rule with the wideband fade flag out of the marks), with
  no failure other than those listed here and runs that the final tree
  passes. The BER sweep, the `dr9_*_long` runs and every long
  random seed were run on 84872ed, which differs from the final tree in the changes that
  this list and the design review describe. The long lists of the unit benches
  (the 10^9-sample strobe count and the 1e-4 loop bandwidths among them) were
  not repeated on this release. Every long random seed passes: gateway `_5` to
  `_9`, `_11` to `_13`, `_15`, `_16` and `_18` to `_20` on earlier trees of this
  release, gateway `_10`, `_14`, `_17` and `_22` to `_24` and telemetry `_9` to
  `_20` and `_22` on 84872ed, gateway `_21` with the step probe fix, telemetry
  `_5` to `_7` on 5dde152, and telemetry `_8`, `_21`, `_23` and `_24` on the
  final tree.
- `make coverage` did not complete with the top-level benches: the gateway
  coverage build took 103 minutes on a shared machine, so the top-level CI runs
  were run one by one with the script's options and merged with the unit
  results (99.0% lines, 96.7% branches, 233 of 258 bins hit, 10 excluded, 25
  listed as missed). The missed bins are 13 frame formats that no CI run sends
  (10 of them 16APSK or 32APSK, 3 in 8PSK), 10 commit kinds crossed with a
  field that no request fell on (a request timed to the field is needed), and
  decimations of 8 and 16, which only the long lists lock at. These figures were
  measured on an earlier tree of this release. Every cover module now waits for
  the first reset, because the gateway bench's clock falls at time 0, and the
  figures were not measured again after that change.
- Mutants: no row is waived and none survives unproved. M03, M18, M59 and M122
  passed every run of their benches on earlier trees and are proved equivalent
  by their own scripts in `dv/mutants/eqy` (eqy for M03 and M18, Yosys and ABC
  for M59 and M122, described in the test plan's mutant section), as are M51,
  M74, M115 and M121. The runner now proves a row listed as equivalent first
  and runs its bench only when the proof does not pass, because no bench can
  kill an equivalent mutant, so CI no longer runs the benches of these eight
  rows. M122 changes the estimate port of `rdm_carrier_fll_est` while its valid
  is low, so it is proved with `o_est` compared only while `o_valid` is high.
  `rdm_carrier_fll` reads the estimate only in the clock after that valid
  (`pv_r` in `rdm_carrier_fll.sv`, which
  registers `o_valid` and gates every use of the estimate), and no testbench reads it otherwise. The proofs of M59 and M122 rest on
  a case split and on helper invariants written for today's `rdm_demap_metric`
  and `rdm_carrier_fll_est`, so a change to either module can make them fail,
  which fails the row. Every unit has at least four rows and one per 200 lines
  of its RTL; `rdm_top`, the two build wrappers, the common package and the
  commit's bank tracker and setting holds (`rdm_cfg_bank`, `rdm_cfg_hold`)
  have none. Rows whose line moved (M31, and M143, M145 and M146 after the
  coefficient range check) are applied by the runner to the nearest matching
  line.
- Not made (Area): the carrier's CORDIC iterations paired per register stage,
  the correlator's magnitude sums shared through prefix sums of the window, and
  Booth digits formed once per coefficient for both rails of a lane.

Failing runs and missed targets:
- `ctrl_rate_37m5_k5_qpsk_d256_noiseless` (gateway) and
  `ctrl_rate_9m375_k5_qpsk_d256_noiseless` (telemetry): with data fields of 256
  symbols at the lowest symbol rate the noiseless QPSK MER over 12 frames is
  37.79 dB (gateway) and 37.34 dB (telemetry) against 38 dB, with every frame
  clean. The 8PSK runs of the same case measure 38.54 and 38.45 dB and pass.
  The mean of the unique word and header over a frame is a line at DC that the
  DC loop takes with the converter offset at zero carrier offset, which limits
  the noiseless MER to about 38.7 dB with the reset unique word (front-end
  chapter), and the chain's other losses take QPSK below 38 dB. Tracking
  shifts of 15 for both loops gave 37.57 dB in the telemetry build.
- `gateway/ctrl_rate_37m5_k5_d16_qpsk_noiseless` (`make test-long`): the same
  line with a data field of 16 symbols: 31.97 dB (the front-end chapter's rule
  gives about 30 dB). No loop shift can meet 38 dB for every legal data-field
  length and unique word, because at zero carrier offset the line cannot be
  told from the converter offset without knowing the frame. Holding the DC loop
  through the unique word and header, with their timing from the synchronizer,
  is not built.
  A second attempt took the offset off in the carrier tracking section, as a
  running mean of y - d over the data symbols subtracted on the way out. It
  gave 43.88 dB (gateway d256), 43.13 dB (telemetry d256) and 38.06 dB
  (d16), but during an FLL pull-in after a clear in lock its estimate from
  wrong decisions reached about 5% of the point amplitude and put bit errors
  into frames that left without the abort flag
  (`gateway/ctrl_commit_fll_clear`), so it was taken out. An estimate gated
  by the loop's lock and bounded in size is not built. With one data symbol
  per frame (`gateway/ctrl_rate_37m5_k5_d1_qpsk_noiseless`, long list) the
  chain measures 29.73 dB.
- `track/short_psk8_phase12`: 8PSK frames of 16 data symbols (18 words) at
  one word per clock from an initial phase of 1.2 rad. The first unique-word
  correction (about 69 degrees) takes effect while the next frame's unique
  word passes the loop, so that unique word is measured half before and half
  after it, the loop rings, and a later unique-word decision of -4,571
  exceeds `slip_limit` (4,096) and aborts a clean frame. The phase taken from
  the last unique-word word is the cause; not fixed.
- `mer_r05_table` of both builds: the B_L*T table of the timing chapter keeps
  1e-3 for QPSK at every roll-off, so that a rate step committed in lock is
  absorbed quickly. At roll-off 0.05 the detector's self-noise then gives 1.1%
  of T of jitter and a noiseless MER of 33.69 dB (gateway) and 34.61 dB
  (telemetry), below the run's bound of 38 dB, though no target is stated for
  QPSK. `mer_r05` programs 2e-4 to measure the matched-filter set (41.71 and
  42.02 dB).
- `telemetry/impair_all_neg` (long list): 8PSK at roll-off 0.10 with the
  all-pass channel of `impair_all` negated (-0.05, beyond the stated limit of
  0.02) measures 36.12 dB against 38 dB. The timing chapter's table
  programs 1e-3 for 8PSK at roll-off 0.10, where the self-noise analysis gives
  0.32% of T of jitter and the run measures 0.54%. With `+bnt=5e-4` (run by
  hand) it measures 36.68 dB with 0.31%, so the loop bandwidth is not the
  main loss. The table's 8PSK criterion, scaled from the
  32APSK target by minimum distance, keeps 1e-3 down to roll-off 0.06 so that
  a step commit at 20 dB is absorbed (`ctrl_random_bit_error_30m7`, roll-off
  0.07, has a bit error at 5e-4), and it does not hold the 38 dB bound that the
  testbench also applies to noiseless 8PSK. `telemetry/impair_all` passes with
  38.46 dB.
- `telemetry/impair_all_ap03`: an all-pass channel of 0.3 is beyond the
  telemetry build's stated limit of 0.02 (interface specification), and the
  noiseless 8PSK MER is 32.05 dB against 38 dB. `impair_all_ap02` and
  `impair_all_neg_ap02` run at the limit.

Weaknesses found by tests or by reading:
- Carrier lock at 6 dB meets 20,000 symbols on every acquisition channel of
  the lists with a margin of about 900 symbols at worst (19,124 symbols,
  gateway `ctrl_acquire_drawn_s185_sps320_r35_pp`). The carrier chapter's
  bound puts the first interpolated frame within four frames (8,832 symbols)
  of the first frame in step, and within five when one pull-in estimate
  lies more than twice `interp_limit` from the residual (about one estimate
  in twenty at 6 dB). The first frame in step came as late as 9,900 symbols
  in the gateway, so such a channel with that estimate can reach about
  20,900 symbols (reasoned, not seen in the 442 runs).
- Gateway `ctrl_acquire_drawn_s8`, `_s27` and `_s185_sps320_r35_pp` (long
  list, known failures): carrier lock is in time, but the first frame that
  begins after it leaves aborted. Before the FLL change 13 telemetry
  channels did the same. The tracking estimates after a switch with a
  residual near the limit reach about 1.6 `interp_limit`; the cause of the
  abort was not analysed.
- Telemetry `ctrl_rate_37m5_k4` (long list, known failure): at 37.5 Mbaud
  behind four halfband stages with frames of 384 symbols, two of the four
  judged frames now leave aborted (2 delivered, 3 expected). The switch to
  tracking waits for settled words after a large pull-in update, 160 words
  or about three such frames; the run passed before the FLL change. Not
  analysed further.
- At 6 dB the pull-in estimates after a real carrier step of 1% of the
  symbol rate in a fade or dropout scatter by 800 to 1,300, more than the
  `interp_limit` within which two held estimates must agree, so the loop
  holds three to six estimates or all of them and relocks late or not within
  20,000 symbols of the end of the gap (gateway `ctrl_fade_jump_neg_6db`,
  `_cfo1_6db`, `ctrl_reacquire_dropout_jump_6db`, long list, known failures;
  the interface specification gives no bound). In
  `gateway/ctrl_fade_jump_neg_6db` the synchronizer's tags also differ from
  its model in one bit (the bank, as read from outside) on 94 words after the
  DEROT_FREQ step is committed out of lock; not analysed. In
  `ctrl_fade_jump_10k_6db` of both builds a frame that begins about 500
  symbols before the loop reaches tracking leaves unaborted with about twice
  the bit errors allowed.
- A Doppler ramp about 10^6 times the stated limit (DEROT_RAMP 2e9, removed
  by the register to within 132 units of `F`) gives 16 to 20 tracking-section
  slips and two or three aborted frames of four in the telemetry build
  (`telemetry/ctrl_acquire_ramp_stress_reg`, `_neg_reg`, `_derot`, long list,
  known failures), also at 100 dB. Half that ramp is clean.
- A commit in lock is done about 2,450 symbols after its target start enters
  the synchronizer (60,000 clocks at 9.375 Mbaud), and a commit starts only
  once the inactive bank has left the chain, so words that stopped in the
  chain without a dropout would hold commits back. Each held `other` setting
  switches at its reader's output, so the unique word and header of the
  target frame can still see the old value for up to the demapper's 17
  clocks. The 768-word span of `rdm_cfg_bank` for frames that the
  synchronizer holds out of lock is reasoned, not measured.
- `ctrl_commit_fll_clear` and `ctrl_commit_decim_hold` pass at their CI
  seeds but fail at other seeds (`+seed=2` to `6`), on the released RTL as
  well: the first frame accepted after an FLL clear leaves with one or two
  bit errors and no abort flag, its frequency still about 5% of the offset
  from where it settles, and after a decimation commit with the loop on hold
  the first frame after the relock has 18 bit errors in its first data
  symbols. Not analysed further.
- In the front end a fade ends early only on a vector within 12 dB of the
  target, so a narrowband signal 20 dB down could still end a hold with a
  single vector 8 dB above its mean (not seen). `frontend/mfilt_agc` fails
  its no-fade check at seeds 2, 25 and 26 of 30 (single faint vectors of
  filtered noise at four lanes), passes at the CI seed, and did so before
  the change of the fade rule.
- The timing step that a word carries to the carrier is the one in force when
  it enters the synchronizer, so a few words around a step switch in lock
  carry a step slightly off. An FLL disable committed in lock splits its
  target frame as a clear did, and no frame is marked while the FLL is off;
  neither is tested.
- The front-end thresholds of the commit sequencer still round down and are
  measured against the first front-end stage only. The front-end and
  decimator group switch instants are not measured by a run, and the
  matched-filter and derotator switch is checked by counting vectors at
  their inputs, not bit-exact through the capture.
- The FLL's signal test still passes a fade that leaves noise at the signal
  level in about 2% of 2-block and 0.2% of 4-block pull-in runs, and during
  acquisition a misplaced first frame can give a random estimate in 0.2 to
  0.9% of 4-block runs (rates from a simulation of the rule, not from a run).
  After a loss of lock with a confirmed frequency such an estimate is held
  unless the next run's estimate agrees within `interp_limit` (about 9e-7 of
  2-block noise runs move `F` that way), and one below `interp_limit` is
  taken alone and moves `F` by less than g `interp_limit`. If such a small
  noise estimate passes the recheck during a fade and the carrier then really
  moves, `confirmed` stays set and the frames of the next pull-in leave
  without the provisional mark (about 5e-5 per 2-block noise run, reasoned).
- The feedforward reference floor rejects only silent references. A reference
  over noise at the signal level is linked and gives a random tracking step
  of up to about 262,144 in `F` per update at `track_shift` 8, bounded only by
  the slip check, in the tracking stage before the synchronizer drops lock.
  The tracking section checks no level of the unique-word phase, so a silent
  or noisy unique word still replaces the phase and counts slips, and its
  frequency integrator random-walks on noise decisions during a fade with
  valid high. Found by reading, no run shows harm.
- While the FLL is held, a loss of frame lock still returns it to the pull-in
  stage, and it cannot return to tracking until the hold is released, so
  frames with pilots are extrapolated from the unique word instead of
  interpolated across pilot blocks. Found by reading.
- A cut through a commit of a decimation change comes without padding, so a
  frame that ends fewer than 4 symbols before the cut position is passed on
  whole in the gateway build, although the equalizer filters its last
  symbols with the points after the cut. Not run.
- Every loss of frame lock, and a fall of timing lock in frame lock, is
  marked on the first word received after it and passes the carrier's
  feedforward section in a queue of four. A timing lock that flickers faster
  than the section drains can fill the queue, and a mark that finds it full
  moves the newest entry to its own word, so the equalizer then restarts late;
  no run fills it. The timing lock is sampled at the synchronizer input, a
  few words after the samples it describes. After the restart the equalizer
  adapts as soon as the locks return, also on words received before them. A
  loss of frame lock without a dropout still reaches the FLL at once. The
  tracking section still holds its phase from the clock of the dropout.
- `rdm_demap_sync.sv` (about 720 lines) and `rdm_carrier_fll.sv` (about 780
  lines, 690 before its assertions) are above the 600-line split guide; the
  loop's fine updates and base tracking could go into a module of their own.
- After a dropout the timing controller moves tau on by the time the gap lost,
  with a step averaged over about 16,384 placements. A clock offset reaches that
  average only about 16,384 vectors after lock or a step change, and over gaps
  of a few thousand clocks its error can move the timing. No frame is held back
  while the timing loop converges after a gap.
- The random test allows a bit error only on a symbol that the channel model's
  ideal receiver also decides wrongly (its own noise projected on the symbol's
  pulse at the true instant and phase). Fades, the all-pass and the echo are
  not undone by that decision, and the total error count is printed.
- An aborted frame that leaves while the input is stopped at the end of a random
  segment is not checked against the frame layout, because the segment's check
  has already run. The scoreboard fails every aborted frame with more symbols
  than its data field, but it finds the frame by the signs of its LLRs and,
  with no frame close, falls back to the longest data field of the last 256
  frames. The top-level model of the output buffer checks beat counts against
  the layout for whole frames only, not for the real beats of a cut frame.
- The noiseless MER wanders over 4-frame windows. In noiseless QPSK runs at
  roll-off 0.20 (`ctrl_impair` with `+esn0=100`, run by hand in a bench copy
  with probes), with the front end's corrections overridden and its gains
  frozen it still spans about 3 dB (gateway 47.80 to 50.81 dB, telemetry
  48.80 to 51.57 dB). The AGC loops are not the cause. At B_L*T 1e-3 the
  timing loop's jitter sets the level, and the carrier tracking loop and, in
  the gateway, the equalizer's adaptation set the spread; their shares were
  not separated. At the reset shifts the DC and IQ loops cost up to 2.3 dB
  more (front-end chapter, Loop noise and the noiseless MER). The MER targets
  are judged over at least 16 frames, and the `fade` run compares the MER
  after the fade with that of the same frames in a reference pass without
  the fade. The chip's own MER readout at the reset window of 1,024 symbols
  holds about 3 LSB at 49 dB, so neighbouring readings differ by 1.2 to 1.8
  dB (demapper chapter).
- With the reset `FRONT_CTRL` and `FRONT_GEAR`, a DC offset and IQ imbalance at
  their limits leave a noiseless MER of 13.4 to 16.8 dB for at least 187 us
  (gateway, with bit errors) and 488 us (telemetry) after reset, so software
  must program the front-end shifts as the interface specification gives
  (Sample input). Seen in `impair_dc_iq` without `+front_ctrl` and
  `+front_track`, run by hand and not kept as a run.
- In `EQ_AUTO` the equalizer restarts from its start taps once it has adapted
  2^14 words (131,072 symbols) in CMA without reaching the DD switch. Below
  the switch (QPSK under about 18 dB Es/N0 at the reset `mer_shift` of 6)
  it therefore restarts every 2^14 adapted words. The BER runs at 1 dB moved
  by at most 0.002 dB (`dr9_long`, `dr9_uw16_long`, `dr9_uw64_long`, run on
  the tree before the settle count), but on a channel with intersymbol
  interference each restart costs a CMA convergence. The unique-word check
  now also runs in CMA and restarts the unit on two failed checks in a row,
  which catches a CMA state a symbol off, but a wrong CMA solution that
  passes the check on magnitudes lasts up to the bound of 2^14 words with its
  frames unmarked, far beyond the 20,000 symbols of the interface. A bound
  that short would restart normal acquisitions, which take up to 3,974
  words to the DD switch in the unit runs. The bound needs a MER window to
  close, so a long `mer_win` delays the restart by up to one window.
- After reset or any level event the equalizer waits 1,024 words (8,192
  symbols) before it adapts, so on a channel with echo or group delay the
  frames of that time pass the start taps. The 1,024 words were sized on
  runs at up to four halfband stages. If the level is unsteady for less time
  than the chain delay, the present flags clear before the first marked
  words arrive and only the 21-word gradient delay drops their updates.
- The tracking section holds on the port's dropout level, as listed below,
  and the loud mark samples the level flags at the compactor output, up to
  250 clocks after the samples were taken at five halfband stages, so the
  end of an unsteady spell can go unmarked. The other way round, a silent
  fade ends the steady flag at the synchronizer input 39 clocks after words
  received before the fade have passed it, and the last frame received whole
  before the fade, which ends 48 symbols before it, leaves aborted
  (`gateway/ctrl_dropout_inflight_fade`, CI list, known failure; clean with
  the fade at symbol 120 and at 1.2 Gbaud).
- A header given up because a later frame took over the header slicer drops
  its frame even when it was a true frame, which after a loss of lock by
  header failures can drop a real frame (not run).
- The level marks take the in-band fade flag and low flag but not the
  wideband ones. The wideband fade flag judged single vectors of four
  samples of a narrowband signal as faint at 9.375 Mbaud, and the wideband
  low flag lags the in-band gain after reset at the lowest level. At four
  lanes the in-band level average of 16 vectors is noisy on filtered noise,
  and in `frontend/mfilt_level_mark` the low flag cleared with the level at
  0.188 of its target instead of 0.25 (0.245 with 16 lanes).
- When a fade hold runs out, the DC estimate takes the mean residual of the
  first 2^12 vectors of the hold. It needs at least half the clocks of the
  hold valid, and an all-zero input from a transport fault that outlasts the
  hold sets the estimate to the mean of zero samples, so a converter offset
  is then taken again at the tracking shift.
- Gateway `ctrl_level_hold_m30_rand_s2` (QPSK at 2.447 samples per symbol, a
  step of -30 dB) judges the last four frames of the run clean, but the run
  ends about 1,850 clocks after the fade hold of 2^13 clocks (53,500 symbols
  at this rate) has run out, while the gains still wind and the frames are
  marked, so they leave aborted. The run passed before the level marks,
  when those frames left unmarked. Not lengthened.
- At 6 dB the timing lock detector drops and returns during acquisition in
  13 of 64 telemetry drawn runs and in the gateway's pinned
  `ctrl_acquire_drawn_s2_sps245_r34_pp` (last gained at 13,717 symbols).
  The lock points of the `ctrl_acquire` runs are read by back-to-back
  polls of `LOCK` and `FLL_STATE` and are late by at most one poll (20 to
  27 symbols in the gateway, 5 to 7 in the telemetry build). The drawn
  runs judge the two frames after lock only.
- Every top-level run prints the frames without the abort flag that matched no
  transmitted frame since its start, but only runs with `+no_unmatched` fail on
  them. Gateway `dr11` prints one.
- In the gateway `ctrl_dropout_inflight` runs (32APSK through an echo), the
  frames after re-acquisition leave without the abort flag and with bit errors
  (111 over the first three in the run stopped at symbol 48) while the
  equalizer converges again from CMA, as the first frames after reset do. The run judges only the frames received whole
  before the gap.
- The carrier holds the loss marks of at most two dropouts inside its
  feedforward section. The bound rests on reasoning (two dropouts that end
  frame lock are at least the flush and a new acquisition apart, about 90
  words, and the section holds about 175), and only the assertion
  `a_loss_room` checks it; no run places two such dropouts that close.
- The tracking section holds its phase while `i_dropout.active` is set and its
  anchor is cleared by `start`, both in the clock of the dropout, so the frames
  received whole that pass it during the flush are tracked with a held phase.
  No run has shown an error from it.
- The FLL rechecks its frequency after a loss of frame lock with the first
  pull-in estimate after the gap that is not held. That estimate has the
  noise of any pull-in estimate, so at low Es/N0 a recheck can fail with the
  carrier in place, and the frames then stay closed as aborted until the loop
  confirms again. The confirmation bound of the carrier chapter assumes
  estimates whose noise is well below `interp_limit` and is not met at 1 dB
  with a unique word of 16 and no pilots. The top-level mark model takes the
  loop's confirmed and recheck state from the design, because the loop has no
  C model.
- Until the first MER window ends, the demapper scales its LLRs for the noise
  variance of 0 dB. With frames of 2 data symbols and the reset window
  (`mer_win` 10) that lasts 512 frames, and 8PSK LLRs at 20 dB are then 1 to 5
  LSB.
- A frame that a dropout hits within about 300 symbols of its start (its unique
  word plus the check latency of 25 input words) may still wait for its check,
  and is then dropped whole and counted in `cut`, whatever its length. A frame
  hit later leaves trimmed with the abort flag.
- A frame that begins fewer than about 48 symbols after the input returns from a
  dropout is not found, because the search takes no hit while any of the last
  24 input words held a flush symbol. With the dropout of
  `ctrl_dropout_65m7_undecided` moved to symbol 400, the next frame begins 35
  symbols after the input returns and is lost, and the frame after it is found.
  At symbol 385 (50 symbols) it is found. This was seen in a probe and is not
  kept as a run.
- A search window that follows exact silence and holds one differential
  product passes, so a fade with valid high that ends during a search starts a
  false frame, and the frames until its header fails are lost.
- The top-level bench programs `search_thresh` 0x9000 unless a run sets it,
  below the reset value 0xCC00. The 17-symbol stall runs set the reset value,
  because 0x9000 takes false peaks on 8PSK data with that unique word.
- Of the Verilator options tried, only `-fno-inline` changes the order of
  processes, and only between processes of different module instances. A race
  between two processes of one instance, such as two blocks of one testbench
  module, keeps its order in every build that was run, so neither option build
  would show it.
- The front-end testbench draws its stimulus with `$urandom` in the driver
  blocks of both instances at the same instant. Verilator 5.052 keeps one
  generator for every process outside a class, where the language gives each
  process its own, so the draws follow the order in which the blocks run. Built
  with `-fno-inline`, 10 of the 16 `frontend` runs print other figures than in
  the default build, and every run passes in both. `front_dc`, for example,
  prints a converged DC estimate of 4799.058 (default) and 4799.504
  (`-fno-inline`) against 4800 at 16 lanes. In a bench copy with a generator
  for each drawing process, the output of all 16 runs was the same in the
  default, `-fno-inline` and `-fno-gate` builds, but `front_iq` and
  `derot_rescale` failed in all three: the telemetry instance's IQ phase
  converged to -2713.3 against -2866.8 within 60, and its rescales did not
  saturate R. Both runs therefore pass only for some random draws, and the
  copy was not kept.
- A probe with a pure distance-weighted FLL tracking gain showed the armed
  stage switch accepting a tracking estimate measured against a frequency from
  before a `clear`. The committed rule does not show it, and it has no test.
  The FLL with the unique word alone (headers not decoded) cannot reach its
  tracking stage at pilot spacing 1,024 at 6 dB.
- The feedforward reference chain links the first reference after a dropout
  to the last one before it only when the input returns in the clock after the
  dropout starts and the next frame starts exactly at the cut. The tracking
  loop keeps its frequency across a gap, and the carrier chapter states what
  each loop keeps.
- The average detector form weights the vectors of its window evenly only
  where the window holds many of them. In the gateway build at sps 4.8 the
  window is two vectors of 3 or 4 symbols, the weights differ by up to 17%,
  and the measured B_L*T is +18% (`loop/bl_gw_sps48_avg`, +13% in the sum form)
  and the noiseless rms timing error at 37.5 Mbaud is 0.243% of T
  (`gateway/ctrl_rate_37m5_k5_qpsk_noiseless`).
- The C model's clearing of the detector's count history on a dropout is not
  compared with the RTL. The detector testbench checks the RTL against its own
  model with dropouts, but the top-level dropout runs turn the unit boundary
  checks off.
- The mean of the unique word and header over a frame is a line at DC. At a
  carrier offset inside the DC loop's notch (the rate runs have none)
  it falls on the converter offset, the DC loop removes it, and every symbol is
  left off its point by that mean, which limits the noiseless MER at every rate
  (front-end chapter, Loop gains). With the reset unique word the limit is
  38.7 dB at 256 data symbols, and shorter data fields or less balanced unique
  words or header codewords give less, whatever the shifts. The blind IQ
  estimates also settle about 0.8% in gain and 0.4 degrees in phase off the
  exact correction with no imbalance when the carrier phase is static, for the
  same reason.
- While a gain loop acquires a weak signal whose vectors vary widely in power
  (four lanes of a narrow band), one vector within 12 dB of the target settles
  the loop, and faint vectors after it are then held as fades. The other
  vectors still wind the gain up, so acquisition is slowed, not stopped
  (`frontend/mfilt_agc_weak` in the telemetry instance).
- A fade with valid high that lasts longer than 2^13 clocks ends the hold, and
  both gains wind up towards their limit, so the signal comes back too hot, as
  every fade did before the hold (design review R9). The timing loop holds
  while the in-band level is more than 6 dB above its target (R48), and the
  frames received while either gain loop's level is that loud are closed as
  aborted (R43). Frames keep flowing through a hold without any mark, and so
  does a signal that clips below that level.
- The testbench merges the slip clocks of the tracking and feedforward models
  for `CNT_TRACK_SLIP`. The feedforward model places a slip one clock after
  the design's pulse and is not compared clock by clock, so a tracking slip
  and a feedforward slip one clock apart would be counted differently from
  the design.
- At a 0.05 roll-off the chain's noiseless MER (40.99 dB gateway, 41.59 dB
  telemetry) is below the 45 dB fixed-point budget, though above the 38 dB
  target. Not analysed.
- The self-noise analysis of the timing chapter underestimates the top-level
  jitter at 1e-3 by about 40% (0.56% against 0.40% of T for 32APSK, 0.43%
  against 0.32% for 8PSK, roll-off 0.10), so the bandwidth table's margin near
  its row edges is smaller than its 7 dB allowance suggests.
- The matched-filter coefficient widths have no margin. The fullest tap of the
  truncated sets checked reaches 0.973 of its range, so a set designed another
  way can be refused with PSLVERR.
- The output buffer is proved only at 3 and 4 rows (3 rows also split 2 and 1
  over two RAM banks) and to bounded depths. The commit in lock is proved only
  with the upstream latencies set to 0 and to 10 clocks, so the shipped lead of
  63 clocks is checked only in simulation. The `rdm_ictl` placement at 16 lanes
  is bounded to 7 clocks, because k-induction did not decide in 30 minutes, so
  later vectors and the rejoin after a dropout are proved only at 4 lanes.
- At the specified Doppler rate of 10 kHz/s the derotator frequency moves by
  less than one LSB over an impairment run, so `impair_ramp_reg` and
  `impair_ramp_fll` cannot fail from the ramp itself; `impair_ramp_stress`
  checks the ramp arithmetic with a far larger ramp.
- The random test checks a step commit in lock to the instant, also after a
  dropout, but APSK segments commit their own step again instead of a changed
  one. With frames of 2 data symbols its scoreboard can match a later
  transmitted frame with the same bits, so one damaged frame can count as
  several unmatched ones.
- The first-check runs at plus and minus 1% carrier offset
  (`ctrl_first_check_cfo1*`) check only the synchronizer's first check. They
  end before carrier lock.
- The carrier loop bench drives one word per clock, above the chip's top rate,
  and the 42-clock FLL pipeline figure of the carrier chapter was measured in
  the telemetry build only.
- The port delays of the layout are taken from the first register clock pin
  that OpenSTA lists, so the skew of a unit's tree (25 to 34 ps in
  `rdm_compact`) moves every port's margin a little. The flow warns that the
  HAxp5, XNOR2 and XOR2 arcs of the fast library are missing from the slow one
  (STA-1111), which may make BC timing of those cells inaccurate. Not analysed.
- The mutant draw classifies lines by pattern, so control and data shares are
  not exactly half each. Rows whose lines moved follow them. M04, M13, M14, M22
  and M44, which had left the table, are back on the lines that now do their
  job and are killed. M26 stays out because its line was removed, and M111 and
  M112 because their fault still does not build.
- slang 11.0 on this machine has no `--strict-driver-checking`, so slang lint
  runs without it.
- During the acquisition of `ctrl_level_m20_20db` an aborted frame of 2,047
  data symbols leaves (258 beats in the gateway, 256 in the telemetry build),
  one symbol short of its data field. The interface specification and the
  synchronizer chapter let a slip take the last symbol off a frame and keep
  its beat count. The
  level test prints such a frame without failing it, and the random test fails
  it. Not analysed further.
- The dropout rule (`+gap_rule`) takes a frame as received whole when its last
  symbol, the lookahead of the decimator, matched filter and interpolator, two
  decimated vectors and one symbol period came in before the first lost sample. It
  allows whole frames missing at the port only up to the frames that the output
  buffer dropped in stalls, pooled over gaps because it cannot tell which frames
  a stall dropped, and it names an aborted frame by the signs of its LLRs. No
  CI run turns it on. At the top rate of each build it passes
  (`ctrl_dropout_gap_rule`, long lists, 13 s gateway and 14 s telemetry).
- The control tests map each placement to converter samples through the
  decimator's numbering from its last flush (decimator and matched-filter
  chapters) and assume that every valid input vector reaches the decimator in
  order. After a dropout that mapping no longer holds, so a timing measurement
  that spans one fails instead of measuring.
