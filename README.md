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
  freeze and override, every saturation counted.
- Decimator: five bypassable polyphase halfband stages sized for their own rates,
  a gearbox back to L-sample vectors, counted saturations, flush on a change of
  decimation.
- Derotator: 32-bit NCO with programmed frequency, Doppler ramp rescaled on a
  change of decimation, FLL steering, frequency tag on every vector.
- Matched filter: 49-tap symmetric RRC with programmable coefficients and an
  in-band gain loop at its output.
- Timing recovery: parallel prefix placing up to L instants per vector with a
  32-bit fraction, exact lane-boundary handling, a two-part prefix for a rate
  switch at an instant inside a vector, 8-tap cubic Farrow interpolators
  evaluated by Horner's rule with one multiply per stage, Gardner detector with
  errors carried across vectors, PI loop filter with a delay compensator and a
  moving sum on the proportional path, bounded window sum, lock detector.
- Word compaction to 8-symbol words, T/2 pairs in the gateway, flagged flush words
  after a dropout.
- Frame synchronizer: differential unique-word search at 8 offsets per word,
  flywheel lock with coherent checks and a miss limit, slip detection, Golay
  (24,12) header decoding, header symbols passed on as known symbols, per-symbol
  tags and beat counts, cuts on a dropout.
- Carrier recovery: two-stage FLL (multi-lag estimator over the unique word and
  header, then reference-to-reference tracking), zero-mean pilot blocks,
  feedforward phase and amplitude references with interpolation of the remainder
  after the applied derotator phase, decision-directed tracking loop with a
  slicer per constellation, unique-word phase replacement and cycle-slip aborts.
- Equalizer (gateway): 16-tap T/2 filter, CMA then decision-directed block LMS
  with a fixed delayed-LMS pipeline, error sliced after the tracking rotation,
  lock gating, unique-word check with restart, freeze and tap readback.
- Demapper: max-log LLRs for QPSK, 8PSK, 16APSK and 32APSK with programmed ring
  ratios, a modulation per symbol from its bank, noise-variance scaling from the
  MER estimator with counted saturation.
- Output buffer of 512 beats with whole-frame admission, whole-frame drops, the
  abort flag, completion of cut frames with zero beats, and AXI4-Stream
  backpressure; the same buffer serves the telemetry soft-symbol stream.
- Registers: APB4 slave with PSLVERR rules, shadow set with commits at frame
  boundaries in lock (one in flight, status readable), two frame configuration
  banks, 45 saturating event counters, a 4,096-symbol capture buffer and a level
  interrupt from a write-one-to-clear status register. The software header is
  `sw/rdm_regs.h`.
- Dropout watchdog: the pending vector is discarded, the loops hold, the chain is
  flushed, the frame being received is cut and frames received whole are
  delivered whole.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
NumPy and SciPy, and a C compiler. `.ci/run` installs the Python packages and runs
the CI targets on a clean clone.

| command | what it does | where it runs |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything -Werror` on both builds | CI |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net | CI |
| `make test` | the C model's self-check and the SciPy filter check (`test-model`), every unit testbench, and the `runs` and `runs_ctrl` lists of the top-level testbenches of both builds | CI |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs applied to copies) against its test | CI |
| `make test-long` | the `runs_long` and `runs_long_*` lists: the 10^9-sample strobe count, the 10^8-sample window-sum bound, the 1e-4 loop-bandwidth runs, the BER sweep, the long timing and DR9 runs, ring-ratio ends, further rates, commits and random seeds, DR10 at 37.5 Mbaud | outside CI |
| `make synth` | OpenROAD-flow synthesis (slang front end, `-noabc`, ASAP7 with the fakeram macros) and OpenSTA at the slow corner on data pins, one SDC at 360 MHz; the gateway unit by unit | outside CI |
| `make test-<unit>` | one unit testbench, for example `make test-ictl` | by hand |

The test command is `make test`. A run passes when it exits 0 and prints
`TEST PASSED`. Runs listed in `dv/known_failures.txt` are known failures: they are
reported but do not fail the target, and each one is in the known-issues list
below. Top-level runs go three at a time (`TOP_JOBS`).

## Repository

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists `gateway.f` and `telemetry.f` |
| `doc/` | specification (`architecture.rst` with the unit chapters), interface and register map (`interface.rst`), design review (`design_review.rst`), test plan (`test_plan.rst`) |
| `dv/unit/` | unit testbenches |
| `dv/top/` | top-level testbenches of both builds |
| `dv/model/` | C reference model over DPI: channel, frame builder, bit-exact units, floating-point receiver |
| `dv/mutants/` | mutant table and the scripts that draw and run it |
| `scripts/` | generators of the constant tables (Farrow branches, halfbands, phasors, reciprocals) and the timing-loop analysis |
| `sw/` | register header |
| `syn/` | elaboration script, synthesis config, SDC, timing script and report summary |

## Measured results

Each figure below was printed by the run named, through the make target named,
on this release. Targets are those of the requirements.

| figure | target | measured | make target (run) |
|---|---|---|---|
| noiseless MER after lock, 32APSK, roll-off 0.10, 200 ppm, gateway with the equalizer | at least 38 dB | 39.58 dB (39.67 dB over the last segments) | `make test` (`gateway/eq_mer`) |
| RMS timing error after lock, whole chain, QPSK, 20 dB, B_L*T 1e-3, against the channel's true delay | at most 1% of T | 0.345% of T (telemetry), 0.358% of T (gateway) | `make test` (`timing`) |
| same at other rates and decimations | at most 1% of T | 0.384% (2.4 Gbaud), 0.375% (1.2 Gbaud, decimation 2), 0.348% (600 Mbaud), 0.334% (150 Mbaud, decimation 4) | `make test` (`ctrl_rate_*`) |
| uncoded QPSK BER against theory at 2 and 6 dB | within 0.2 dB | -0.003 and 0.039 dB (telemetry), 0.075 and 0.036 dB (gateway) | `make test` (`ber_short`) |
| timing and carrier lock from 200 ppm and 1% carrier offset at 6 dB, pilots every 1,024 | within 20,000 symbols | timing lock at 1,790 (telemetry) and 7,211 (gateway) symbols; carrier lock not reached (known issue) | `make test` (`acquire`) |
| FLL pull-in from +2% of the symbol rate, 20 dB | none stated | carrier lock at 30,830 (telemetry) and 31,210 (gateway) symbols | `make test` (`pullin_pos`) |
| FLL pull-in, unit bench with the feedforward section, sps 3.3 | none stated | tracking stage from symbol 5,720 (+2%) and 8,024 (+1% at 6 dB, P 1,024) | `make test-carrier` (`fll_pull_pos`, `fll_pull_6db`) |
| noiseless MER of the chain with the matched-filter sets of roll-off 0.05, 0.10, 0.35, QPSK | none stated (budget 45 dB) | 41.04, 46.04, 48.32 dB (telemetry); 40.40, 44.84, 47.01 dB (gateway) | `make test` (`mer_r05`, `mer_r10`, `mer_r35`) |
| DR12 frame, 32APSK, N 2,047, P 1,024, unique word 64, MER of the last segments | at least 38 dB | 42.43 dB | `make test` (`gateway/dr12`) |
| measured B_L*T against 1e-2, 1e-3, 1e-4 programmed, 20 dB | within 20% | telemetry +6%, +2%, +1%; gateway -13%, +4%, +7%; gateway at sps 4.8 +13%; worst alignment -19% (gateway, delay 0.2 samples) | `make test-loop` and `make test-long` (`bl_*`, table in `doc/units/ted.rst`) |
| mean timing error at 200 ppm, 2.4 Gbaud, B_L*T 1e-2 and 1e-3 | under 0.1% of T | -0.006% and -0.029% of T (before the moving sum; not rerun) | `make test-loop` (`ppm200`) |
| strobe count over 10^9 samples against samples / 2H | within one symbol | 0.32 symbols (not rerun on this release) | `make test-long` (`ictl/strobe_count_1e9`) |
| decimator alias rejection and passband ripple, 1 to 5 stages, both builds | at least 60 dB | 71.6 to 80.7 dB, ripple 0.0021 to 0.0056 dB | `make test-decim` (`tones`) |
| output stall of 256 beats at the highest beat rate, gateway 32APSK and telemetry soft stream 8PSK | no drop | no drop; longer stalls drop whole frames, counted equal to the frames missing | `make test` (`ctrl_stall_32apsk`, `ctrl_stall_soft_8psk`) |
| capture of 4,096 final symbols armed at once and at a frame start | equal to the model's symbols | equal, one wait state per read, PSLVERR while filling | `make test` (`ctrl_capture`) |

Synthesis (`make synth`, slow corner, data pins before placement, 2,778 ps).
The telemetry build whole was killed by the out-of-memory killer twice (Yosys at
5.6 GB plus ABC at 5.8 GB on a 24 GB machine shared with other jobs), so no
whole-build figure exists. The gateway is synthesized unit by unit, as
`make synth-gateway` does. The figures below come from the RTL at an earlier
point of this release: `rdm_demap` before the APSK demapper, and `rdm_front`,
`rdm_ted`, `rdm_ictl`, `rdm_compact`, `rdm_regs`, `rdm_obuf` and
`rdm_carrier_ff` before their later changes. `rdm_mfilt` at 16 lanes and
`rdm_demap_sync` were stopped when ABC passed 4.9 and 5.7 GB, and the equalizer,
the tracking section, the FLL, the commit sequencer and the dropout watchdog were
not synthesized. No unit that finished has a failing endpoint, so no path was
pipelined for timing.

| unit (gateway parameters) | cells | area um2 | RAM macros | worst slack ps |
|---|---|---|---|---|
| rdm_interp | 645,717 | 76,586 | 0 | +1,310 |
| rdm_carrier_ff | 433,978 | 71,133 | 6 | +1,209 |
| rdm_decim | 190,631 | 23,571 | 0 | +1,296 |
| rdm_front | 160,239 | 20,393 | 0 | +864 |
| rdm_derot | 158,227 | 20,399 | 0 | +376 |
| rdm_ted | 133,404 | 16,562 | 0 | +302 |
| rdm_demap | 109,297 | 13,338 | 0 | +1,024 |
| rdm_ictl | 32,829 | 3,765 | 0 | +430 |
| rdm_regs | 23,329 | 3,243 | 0 | +1,156 |
| rdm_compact | 14,686 | 1,855 | 0 | +1,507 |
| rdm_obuf | 11,259 | 9,915 | 3 | +950 |
| rdm_mfilt, telemetry parameters (4 lanes) | 552,052 | 63,984 | 0 | +958 |

## Known issues

Each line is a feature not built yet, a failing run, a missed target or a
weakness found by a test or by reading, with its reason. Failing runs are listed
in `dv/known_failures.txt` so that they are reported without failing CI.

Not built yet:
- `make pnr`, coverage and formal targets. `make synth` exists, but the
  telemetry build whole has not fitted in memory beside other jobs and several
  units of the gateway were not synthesized (see the results above).
- The synchronizer's header engine does not take the derotator frequency that
  words carry, so while the FLL pulls in, headers are combined with a stale
  frequency and fail or are miscorrected. This is the main cause of the
  `acquire` failure below.

Failing runs and missed targets:
- `telemetry/acquire`, `gateway/acquire`: the lock target (timing and carrier
  lock within 20,000 symbols from 200 ppm and 1% carrier offset at 6 dB, pilots
  every 1,024) is missed. Timing locks at 1,790 and 7,211 symbols, but the FLL
  does not stay in its tracking stage, because corrupt headers during pull-in
  (above) give it wrong estimates. Two attempts were made (the armed stage switch
  and the in-step rule for estimation runs); the best figure is no carrier lock
  within the run.
- `gateway/pullin_neg`: pull-in from -2% of the symbol rate does not reach
  carrier lock within 60,000 symbols in the gateway (the telemetry build locks at
  45,170 symbols), for the same header cause.
- `telemetry/slip_8psk`, `gateway/slip_16apsk`, `gateway/slip_32apsk`: a phase
  step in mid-frame is not counted as a cycle slip and the damaged frame is
  delivered as good. The cause has not been found. A likely one, not checked, is
  that the feedforward section's references after the step already carry the
  new phase, so the tracking section sees little difference at the next unique
  word.
- `gateway/eq_echo_32apsk`: on the two-path echo at 32APSK the equalizer ends at
  15.3 dB, below the run's 30 dB bound. An earlier analysis on this release found
  that with the reset values the equalizer switches to decision-directed mode on
  the unequalized eye (`mer_shift` 4 switches at 12 dB) and that CMA degrades an
  open 32APSK eye; `mer_shift` 7 and `dd_shift` 8 gave clean frames but 26.9 dB,
  still below the bound.
- `gateway/fade` (design review R2 at the top level): after a fade with valid
  high the MER is more than 1 dB worse than before it, and the equalizer's
  output differs from its bit-exact model after the fade. The unit bench's
  `eq/fade_r2` passes. Not analysed.
- `gateway/eq_modes`: a tap read in frozen mode differs by one LSB from the one
  before, after the freeze was seen in `EQ_STATE`; not analysed further.
- `sync/slip_twice`: when two consecutive frames slip the same way, the second
  frame's check was armed before the first slip was decided, so that frame is
  counted as a unique-word miss instead of a slip.
- `gateway/dr9_uw16` and the long runs `telemetry/dr9_uw16_long`,
  `gateway/dr9_uw16_long`, `sync/dr9_uw16_long`: with a 16-symbol unique word at
  1 dB in lock, frames are lost against DR9 (the telemetry short run passes on
  this release). The long runs were not rerun on this release.
- `telemetry/ber_sweep`, `gateway/ber_sweep`, `telemetry/dr9_long`,
  `gateway/dr9_long` (outside CI, not rerun on this release): the last figures
  were a BER loss at 1 dB of 0.209 dB (telemetry) and 0.204 dB (gateway) against
  0.2 dB with a 32-symbol unique word and no pilots.
- The long lists (`make test-long`) were not run on this release, apart from the
  loop-bandwidth runs. The ring-ratio runs `gateway/frames_*_ring_*` there are
  listed as failing: the testbench builds the channel's constellation from a
  ratio rounded differently from the register value.
- Mutant M12 survives: no synchronizer test cancels a frame decision before its
  frame is applied. Mutants M03 and M18 are waived as equivalent, with the
  reasons in `dv/mutants/waivers.tsv`.

Weaknesses found by tests or by reading:
- The detector sums the errors of a vector and the loop gains are scaled by the
  nominal symbols per vector, instead of dividing by the count through a
  reciprocal table; `doc/units/ted.rst` gives the figures of both forms.
- At a 0.05 roll-off the chain's noiseless MER (40.4 to 41.0 dB) is below the
  45 dB fixed-point budget, though above the 38 dB target. Not analysed.
- The equalizer takes the tracking phase from 17 clocks before the word, which
  lags a phase ramp, and its delayed-LMS delay is fixed in clocks rather than
  words.
- In the telemetry build the tracking section's 32-word delay line is about 14
  kbit of flip-flops rather than RAM.
- The output buffer gives the zero beats of a cut frame a symbol count of 8,
  so a cut frame can carry up to 7 zero symbols beyond its real end.
- A miscorrected header codeword that still matches the configuration makes the
  FLL take wrong known symbols for one frame; the spare header bits are not
  checked.
- `rdm_carrier_tag.sv` (about 790 lines) and `rdm_demap_sync.sv` (about 670
  lines) are past the 600-line split of the house style.
- The FLL with the unique word alone (headers not decoded) cannot reach its
  tracking stage at pilot spacing 1,024 at 6 dB; the estimate is too noisy.
- The matched-filter set at roll-off 0.05 leaves the MER target 5.9 dB of cascade
  margin only.
- The mutant draw classifies lines by pattern, so control and data shares are not
  exactly half each. Rows whose lines were reformatted or moved to a split file
  follow them; M22 left the table because its line is gone.
- slang 11.0 on this machine has no `--strict-driver-checking`, so slang lint runs
  without it.
