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
  (24,12) header decoding with the spare bits checked, header and check words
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
  cycle slips from either section counted and closing their frame as aborted.
- Equalizer (gateway): 16-tap T/2 filter, CMA then decision-directed block LMS
  with a delayed-LMS pipeline of 22 words, error sliced after the tracking
  rotation, lock gating, unique-word check with restart, freeze and tap readback
  from the clock after the select.
- Demapper: max-log LLRs for QPSK, 8PSK, 16APSK and 32APSK with programmed ring
  ratios, a modulation per symbol from its bank, noise-variance scaling from the
  MER estimator with counted saturation.
- Output buffer of 512 beats (a parameter) with whole-frame admission, whole-frame drops, the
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
  delivered whole.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible,
SymbiYosys with yices, eqy with bitwuzla, ccache, Python 3 with NumPy, SciPy and
docutils, and a C compiler. `.ci/run` installs ccache and the Python packages,
fails when any other tool is missing, and runs the CI targets on a clean clone in
one `make -j` so that the mutants and proofs overlap the top-level runs.

| command | what it does | where it runs |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything -Werror` on both builds, Verible formatting of `rtl/`, and every document parsed by docutils without a warning | CI |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net | CI |
| `make test` | the C model's self-check and the SciPy filter check (`test-model`), every unit testbench, and the `runs` and `runs_ctrl` lists of the top-level testbenches of both builds | CI |
| `make mutants` | every row of `dv/mutants/mutants.tsv` (deliberate test bugs applied to copies) whose unit bench passes its own tests, the run named in the row first; a survivor has passed every run of its bench, and one listed in `dv/mutants/equivalent.tsv` passes only when eqy proves it equivalent | CI |
| `make formal` | SymbiYosys on `rdm_ictl`, `rdm_ted`, `rdm_obuf`, `rdm_compact` and `rdm_commit` at small sizes, then the same properties as concurrent assertions in Verilator | CI |
| `make formal-long` | the proofs too slow for CI: `rdm_ictl` placement and window sum at 16 lanes, and the commit in lock | outside CI |
| `make coverage` | line and branch coverage of `rtl/*.sv` and the bins of the covergroups in `dv/coverage` over the CI runs of every testbench, with the exclusions of `dv/coverage/exclusions.tsv` (about 40 CPU minutes) | outside CI |
| `make test-long` | the `runs_long` and `runs_long_*` lists: the 10^9-sample strobe count, the 10^8-sample window-sum bound, the 1e-4 loop-bandwidth runs, the BER sweep, the long timing, acquisition and DR9 runs, ring-ratio ends, DR7 at 32APSK, equalizer convergence at the other modulation, further rates, commits and random seeds, DR10 at 37.5 Mbaud | outside CI |
| `make synth` | OpenROAD-flow synthesis (slang front end, `-noabc`, ASAP7 with the fakeram macros) and OpenSTA at the slow corner on data pins, one SDC at 360 MHz: `synth-gateway` unit by unit (the largest units as parts, `rdm_demap_sync` with only its correlator and coherent check blackboxed), `synth-telemetry` whole; `synth-whole-gateway` is the one-run flow | outside CI |
| `make pnr` | the OpenROAD flow through routing (`PNR_ROUTE`) or detailed placement (`PNR_PLACE`) for the telemetry build whole and the gateway unit by unit, setup at WC and hold at BC read into one table by `syn/pnr_summary.py`, then the routed `rdm_commit` in Icarus from X (`pnr-gls`) | outside CI |
| `make test-<unit>` | one unit testbench, for example `make test-ictl` | by hand |

The test command is `make test`. A run passes when it exits 0 and prints
`TEST PASSED`. Runs listed in `dv/known_failures.txt` are known failures: they are
reported but do not fail the target, and each one is in the known-issues list
below. Top-level runs go three at a time (`TOP_JOBS`). `RUN_ONLY`, a regular
expression over run names, keeps part of a list (for example
`RUN_ONLY='acquire|pullin_.*' make test-top-gateway`). The time of a dry run of
`.ci/run` is given at the end of the known-issues list.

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
final tree of this release; the others say when they were measured.

| figure | target | measured | make target (run) |
|---|---|---|---|
| noiseless MER after lock, 32APSK, roll-off 0.10, 200 ppm, gateway with the equalizer | at least 38 dB | 40.67 dB | `make test` (`gateway/eq_mer`) |
| RMS timing error after lock, whole chain, QPSK, 20 dB, B_L*T 1e-3, against the channel's true delay | at most 1% of T | 0.345% of T (telemetry), 0.359% of T (gateway) | `make test` (`timing`) |
| same at other rates and decimations | at most 1% of T | 0.384% (2.4 Gbaud), 0.375% (1.2 Gbaud, decimation 2), 0.347% (600 Mbaud), 0.334% (150 Mbaud, decimation 4) | `make test` (`ctrl_rate_*`) |
| uncoded QPSK BER against theory at 2 and 6 dB | within 0.2 dB | -0.005 and 0.035 dB (telemetry), 0.022 and 0.034 dB (gateway) | `make test` (`ber_short`) |
| uncoded QPSK BER against theory, 1 to 8 dB, 10^6 symbols per point, 32-symbol unique word, no pilots | within 0.2 dB | worst point 1 dB: 0.125 dB (telemetry), 0.147 dB (gateway); the sweep was measured during integration, and the 1 dB point again on the final tree, where no frame was lost or unmatched | `make test-long` (`ber_sweep`, `dr9_long`) |
| uncoded QPSK BER against theory at 1 dB in lock, 80,000 symbols, unique word of 16, 32 and 64 symbols, no frame lost | within 0.2 dB | 0.153, 0.078 and 0.123 dB (telemetry); 0.162, 0.093 and 0.117 dB (gateway) | `make test` (`dr9_uw16`, `dr9_uw32`, `dr9_uw64`) |
| same with a 64-symbol unique word over 10^6 symbols, no frame lost or unmatched | within 0.2 dB | 0.109 dB (telemetry), 0.115 dB (gateway), 489 frames each | `make test-long` (`dr9_uw64_long`) |
| timing and carrier lock from 200 ppm and 1% carrier offset at 6 dB, pilots every 1,024 | within 20,000 symbols | timing lock at 1,790 and carrier lock at 17,634 symbols (telemetry); 7,211 and 18,014 symbols (gateway) | `make test` (`acquire`) |
| FLL pull-in from +2% and -2% of the symbol rate, 20 dB | none stated | carrier lock at 18,650 and 19,790 symbols (telemetry), 20,170 and 20,170 symbols (gateway) | `make test` (`pullin_pos`, `pullin_neg`) |
| noiseless MER after lock with a DC offset of 5% of full scale, IQ imbalance of 1 dB and 5 degrees, 200 ppm, roll-off 0.10 (gateway 32APSK, telemetry 8PSK) | at least 38 dB | 40.35 dB (gateway), 43.70 dB (telemetry); with the ramp and an all-pass channel of 0.3 as well 39.93 dB (gateway, `impair_all`); timing and carrier lock at 7,238 and 6,998 symbols (gateway), 1,797 and 6,598 symbols (telemetry) | `make test` (`impair_dc_iq`) |
| same with a Doppler ramp of 10 kHz/s, register programmed and FLL alone, and a stress ramp of about 1e-9 of the symbol rate per symbol with the register | at least 38 dB | 40.43, 40.43, 40.15 dB (gateway); 43.58, 43.62, 44.09 dB (telemetry, measured on the tree before the last synchronizer and carrier changes) | `make test` (`impair_ramp_reg`, `impair_ramp_fll`, `impair_ramp_stress`) |
| DR12 frame, 32APSK, N 2,047, P 1,024, unique word 64, MER of the last segments | at least 38 dB | 42.07 dB | `make test` (`gateway/dr12`) |
| equalizer from centred taps, noiseless: group-delay channel at QPSK, two-path echo at 32APSK | none stated (runs' bounds 30 dB) | 43.54 dB and 33.91 dB | `make test` (`eq_gd_qpsk`, `eq_echo_32apsk`) |
| noiseless MER of the chain with the matched-filter sets of roll-off 0.05, 0.10, 0.35, QPSK | none stated (budget 45 dB) | 41.05, 45.98, 48.71 dB (telemetry); 40.40, 44.51, 46.97 dB (gateway) | `make test` (`mer_r05`, `mer_r10`, `mer_r35`) |
| measured B_L*T against 1e-2, 1e-3, 1e-4 programmed, 20 dB | within 20% | telemetry +6%, +2%, +1%; gateway -13%, +4%, +7% (this release); gateway at sps 4.8 +13% and worst alignment -19% (gateway, delay 0.2 samples) measured on the previous release, the sum form bit-exact since | `make test-loop` and `make test-long` (`bl_*`, table in `doc/units/ted.rst`) |
| false search peaks on QPSK data without frames at Es/N0 1 dB, reset `search_thresh` (0xCC00), unique word of 16, 24 and 64 symbols | rare (the runs allow one in 500 searched words) | one in 1,120 searched words, none in 29,881, none in 29,881 | `make test` (`sync/false_peaks_uw16`, `_uw24`, `_uw64`) |
| rms timing error and measured B_L*T with the per-clock average detector form (`TED_CTRL.average`, not the reset form), 20 dB | at most 1% of T, within 20% | telemetry rms 1.02%, 0.90%, 1.00% of T at 0, 100, 200 ppm, B_L*T +25%, +9%, +26% at 1e-2, 1e-3, 1e-4; gateway rms 0.35%, 0.30%, 0.32% of T, B_L*T -12%, +5%, +8% | `make test-loop` and `make test-long` (`*_avg`, table in `doc/units/ted.rst`) |
| strobe count over 10^9 samples against samples / 2H | within one symbol | 0.32 symbols (not rerun on this release) | `make test-long` (`ictl/strobe_count_1e9`) |
| decimator alias rejection and passband ripple, 1 to 5 stages, both builds | at least 60 dB | 71.6 to 80.7 dB, ripple 0.0021 to 0.0056 dB | `make test-decim` (`tones`) |
| output stall of 256 beats at the highest beat rate, gateway 32APSK and telemetry soft stream 8PSK | no drop | no drop; longer stalls drop whole frames, counted equal to the frames missing | `make test` (`ctrl_stall_32apsk`, `ctrl_stall_soft_8psk`) |
| capture of 4,096 final symbols armed at once and at a frame start | equal to the model's symbols | equal, one wait state per read, PSLVERR while filling | `make test` (`ctrl_capture`) |
| line and branch coverage of `rtl/*.sv`, CI runs of every bench | 90% each | 99.3% lines (5,326 of 5,365), 96.8% branches (1,564 of 1,616), every CI run passing or listed; measured before the cover points were added | `make coverage` |
| line, branch and bin coverage, unit CI runs, with the cover points | 90% each, every bin hit or listed | 99.1% lines (5,374 of 5,422), 96.2% branches (1,588 of 1,650), 195 of 234 bins hit, 7 excluded and 39 listed as missed; the top-level runs are not in it, so the target is not met | `make coverage` (`coverage.sh` on the unit benches) |
| formal proofs | none stated | `rdm_ictl` placements equal to a one-sample-at-a-time NCO at 4 lanes, and its window sum without wrap at 4 lanes, proved by induction; `rdm_ted` loop filter without wrap at 4 and 16 lanes, compactor and commit sequencer proved by induction; output buffer bounded to 16, 14 and 22 clocks, with the level rule also for pad records; commit progress bounded to 30 clocks | `make formal` |
| formal proofs outside CI | none stated | `rdm_ictl` window sum at 16 lanes proved by induction; commit in lock bounded to 14 clocks (a run to 20 clocks stopped after 25 minutes), which reaches the target search, the bank flip and the arming of the target but not the switch; `rdm_ictl` placement at 16 lanes stopped undecided after 16 minutes | `make formal-long` |
| mutants | every one killed, at most two waived | 107 of 124 killed, M03 and M18 waived, M51 proved equivalent by eqy, 14 survivors listed in the known issues | `make mutants` |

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
`rdm_eq_update`, `rdm_eq_error`, `rdm_eq_uw`) and `rdm_demap_sync`. The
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
| `rdm_mfilt`, 16 lanes | earlier (lane RTL unchanged since) | 2,531,739 | 287,098 | 0 | +990 | lane: coefficient to first product |
| `rdm_interp` | earlier | 645,717 | 76,586 | 0 | +1,310 | |
| `rdm_carrier_ff` | 67286ad, before the later reference changes | 451,451 | 73,734 | 6 | +857 | input tags to the tag stage (`u_tag/s1_z_re_r`) |
| `rdm_carrier_track`, its two rotators blackboxed | 3de1df8 | 298,556 | 36,509 | 0 | +244 | configuration to the phase accumulator (`theta_r`) |
| `rdm_demap_sync_corr` | earlier | 343,025 | 38,732 | 0 | +917 | |
| `rdm_demap_sync_coh` (with `rdm_demap_sync_hdr`) | earlier | 200,083 | 23,393 | 0 | +876 | |
| `rdm_decim` | earlier | 190,631 | 23,571 | 0 | +1,296 | |
| `rdm_front` | earlier | 160,239 | 20,393 | 0 | +864 | |
| `rdm_derot` | earlier | 158,227 | 20,399 | 0 | +376 | |
| `rdm_ted` | earlier | 133,905 | 16,632 | 0 | +294 | configuration to the loop-filter output |
| `rdm_carrier_track_rot` | earlier | 111,423 | 12,153 | 0 | +999 | |
| `rdm_demap` | earlier | 109,297 | 13,338 | 0 | +1,024 | |
| `rdm_demap_sync`, all parts but the two above in place | 3de1df8 | 69,074 | 25,424 | 11 | +207 | port to port, frame configuration to `o_arm`; +343 inside, dropout to the tag unit's cut |
| `rdm_eq_error` | 3de1df8 | 357,805 | 42,708 | 0 | +295 | phasor to the rotation stage (`rot_c_r`) |
| `rdm_eq` own logic, with its control and phasor, four parts blackboxed | 3de1df8 | 8,342 | 1,482 | 0 | +1,262 | track phase to the phasor |
| `rdm_eq_uw` | 3de1df8 | 36,998 | 4,515 | 0 | +1,373 | frame configuration to the unique-word selection |
| `rdm_carrier_fll` | earlier | 53,246 | 6,119 | 0 | +1,364 | |
| `rdm_ictl` | earlier | 33,043 | 3,793 | 0 | +411 | |
| `rdm_regs`, with capture | earlier | 30,467 | 9,631 | 2 | +1,034 | PENABLE to PSLVERR |
| `rdm_compact` | earlier | 14,686 | 1,855 | 0 | +1,507 | |
| `rdm_obuf` (LLR width, `syn/synth.sh gateway OUT rdm_obuf DATA_W=240`) | after the zero-beat layout change | 16,744 | 7,814 | 2 | +576 | port `i_info` to the layout position register |
| `rdm_commit` | earlier | 10,407 | 1,115 | 0 | +106 | |
| `rdm_dropout` | earlier | 252 | 33 | 0 | +1,625 | |

With its two rotators at the earlier figure, `rdm_carrier_track` comes to about
521,400 cells and 60,800 um2. `rdm_eq` has no total: its filter and update parts
were not synthesized on this release. `rdm_carrier` own logic,
`rdm_mfilt` shared logic, `rdm_obuf_layout` and the telemetry build whole were
not run either.
Every unit run on this release meets timing at the slow corner.

### Area

The three largest blocks were broken down from the hierarchical statistics of
their `make synth` runs and from Yosys's operator counts after coarse
synthesis (`synth -run :fine`) on the same tree. The flow already maps every
multiplier of 10 bits or more as a Booth multiplier, and all figures include it.
Other adder architectures of the flow (`SYNTH_WRAPPED_ADDERS`) were not tried.

| block | what dominates | what the arithmetic does not need |
|---|---|---|
| `rdm_mfilt_lane`, one of 16 lanes (158,000 cells) | 50 signed 16 x 13 multipliers, with 48 pair adders of 13 bits and 48 tree adders of 30 to 34 bits | Every coefficient is 16 bits, but the sets that `dv/scripts/design_filters.py` designs for roll-off 0.05 to 0.35 at 2.4 to 4.8 samples per symbol need at most 10 bits for `coef[0..9]`, 11 for `coef[10..15]`, 12 for `coef[16..19]`, 13 for `coef[20..21]`, 14 for `coef[22]` and 15 for the two centre coefficients. That is 284 coefficient bits instead of 400, about 29% fewer Booth partial products, with a range rule in the register map. |
| `rdm_carrier_ff` (451,451 cells, 73,734 um2) | the 16 rotation CORDICs: 194,872 cells, 23,276 um2 (41% of the standard-cell area) and 14,672 flops, 917 a CORDIC | Each CORDIC registers x, y and the angle after every one of its 14 iterations, although an iteration is one 22-bit add and a mux. Two iterations a stage would halve those flops and shorten the sideband delay lines with the same arithmetic. The 22-bit working width is also above what the 12-bit output needs, but narrowing it changes the rounding. |
| `rdm_demap_sync_corr` (343,000 cells) | the three tap trees (real, imaginary, magnitude) of 8 offsets x 63 taps, about 504 multi-operand adders of 18 bits, and 2,040 operand muxes of 18 bits; the 32 multipliers are a small share | The 12-bit terms need 14 bits after the first level and 16 after the second, not 18. Each tap negates its term before the mux, where an inversion and a count of inverted taps added once would give the same sum. The 8 magnitude sums cover overlapping windows of the same values, so one shared sum and the terms at each end would replace seven of the eight trees. |

None of these changes is made in this release. Each is listed in the known
issues.

### Layout

`make pnr` takes each block through the OpenROAD flow with the configuration
and SDC of synthesis: the 2,778 ps clock with 50 ps of uncertainty, and separate
maximum (833 ps) and minimum (20 ps) input and output delays on every port. The
flow places the fakeram macros, repairs setup at the WC corner and hold at the
BC corner, and routes. The telemetry build is taken whole. The gateway is taken
unit by unit, because the gateway and its largest units are far above what can
be routed in the memory available here (about 60,000 ASAP7 cells take 18 GB to
route). A unit that cannot be routed is taken through detailed placement only
and timed there with placement parasitics (`PNR_PLACE` in the Makefile).
`syn/pnr_summary.py` reads the flow's logs and reports into the table below. It
fails a row that has not reached its stage, or has a router DRC violation or a
negative setup or hold slack at either corner. After layout the routed netlist
of `rdm_commit` is simulated in Icarus from unknown register state with the
platform's cell models (`syn/rdm_gls_commit_tb.sv`), and every output must be
known from the first clock after reset on.

Each row below is one run of `syn/pnr.sh` as `make pnr` calls it. The RTL of
these three units is the same on the final tree as in the tree of each run.

| block | tree | stage reached | cells | area um2 | utilization | setup WNS at WC ps | setup TNS at WC ps | hold WNS at BC ps | router DRC | run time min | peak memory GB |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `rdm_dropout` | 2c5d469 | routed | 355 | 37 | 0.46 | +1,579.8 | 0 | +4.7 | 0 | 9.3 | 1.15 |
| `rdm_commit` | 67286ad | routed | 10,777 | 1,103 | 0.44 | +505.8 | 0 | +2.4 | 0 | 113.8 | 2.92 |
| `rdm_demap_sync_search` | 3de1df8 | routed | 3,584 | 335 | 0.54 | +189.0 | 0 | +0.3 | 0 | 30.1 | 1.59 |
| telemetry build whole | 2c5d469 | synthesis, stopped in technology mapping | not reached | | | | | | | 9 (processor) | 3.9 |

Cells, area and utilization are those of the flow's final report, and peak
memory is that of its largest step. The other rows of `PNR_ROUTE` and `PNR_PLACE` were not run.

The routed `rdm_commit` leaves reset with every output known in the Icarus
check from X (`make pnr-gls`, `TEST PASSED`). Run times are those of a machine
loaded far beyond its cores by other work, so they are several times what the
flow needs alone.

## Known issues

Each line is a feature not built yet, a failing run, a missed target or a
weakness found by a test or by reading, with its reason. Failing runs are listed
in `dv/known_failures.txt` so that they are reported without failing CI.

Not built yet:
- `make pnr` is not complete, so the target fails. Of the gateway units it
  names, only those in the layout table were run, for lack of time on a shared
  machine. The telemetry build whole was started, but its synthesis was stopped
  during Yosys's technology mapping (flow step 1_2_yosys, 3.9 GB at that point,
  9 minutes of processor time) and never reached a cell count, placement or
  routing. The top-level test on a synthesized netlist was not run, and the
  gate-level check from X covers `rdm_commit` only.
- `make synth` was not run as one command on this release. The units of the
  synthesis table marked with a tree were run one at a time through
  `syn/synth.sh`, and the others keep figures from earlier trees, so later
  changes are untimed, among them the stage-5 product of `rdm_ted` and the
  reference changes of `rdm_carrier_ff`. The telemetry build was not
  synthesized whole.
- The synchronizer's frequency estimate, its sliced header code bits and its
  outputs to the commit sequencer are compared with its model and reported, but a
  mismatch there does not fail a run yet. They matched in every run of both
  top-level lists before the last rebase. In `dv/unit/sync` `short` (and the
  `reset_state_*` runs, which use it) the last two code bits of one header differ
  from the model (RTL 0x28e004, model 0xe8e004 at clock 252), where the data field
  is so short that the next frame becomes active in the header engine during that
  header. The decoded header, the tags and the events still match.

- The long runs were not repeated on the final tree of this release: the BER
  sweep at 1 to 8 dB with 10^6 symbols per point, the 10^9-sample strobe count,
  the 1e-4 loop bandwidths, DR10 at 37.5 Mbaud, the ring-ratio ends and the
  long acquisition run (`make test-long`). Their rows in the measured table say
  which tree they come from. The DR9 long runs were rerun during this release.

Failing runs and missed targets:
- `make coverage` was measured on the unit benches only, the synchronizer
  bench with the `cfg_reset` argument that its tree lacked added by hand. The
  top-level benches had not finished their build, so the top-level bins
  (decimation, commit kinds, frame formats of the other modulations) have no
  figure yet.
- The dropout-per-field bins cannot see a dropout in the unique word, header
  or pilots, because they read the field at the synchronizer output, where the
  symbols between the cut and the flush carry no field. They need the frame
  position at the cut.
- Cover bins that need a new stimulus: a lone mid-symbol instant in lane 3 of
  a 4-lane vector, `tready` low for 16 to 255 and for 257 to 1,023 clocks at
  the output buffer bench, a slip in the acquire state, and pilots with unique
  words of 17 to 31 and 33 to 63 symbols in the synchronizer bench.
- `gateway/fade` (design review R2 at the top level): frames after a fade with
  valid high are clean, but the MER after it is 41.58 dB against 46.78 dB
  before it. Both AGCs now hold through a fade and the timing integrator holds
  while the in-band loop reports one, so the signal no longer returns hot and
  the integrator's kick fell from about 2.8e6 to 5.5e4 (units of 2^-32 samples
  per step). The remaining loss is in the front end's DC and IQ loops at their
  reset shift of 8, whose estimates wander with the signal's own content (DC by
  about 2 LSB). With the DC and IQ estimates forced to zero, in a probe of the
  same run that is not in the tree, it gives 49.7 dB before and 49.2 dB after
  the fade. A tracking gear for those loops is not built.
- The per-clock average detector form (`TED_CTRL.average`) misses the targets
  in the telemetry build: rms timing error 1.02% and 1.00% of T at 0 and
  200 ppm (`loop/jit_tm_0ppm_avg`, `loop/jit_tm_200ppm_avg`) and measured
  B_L*T +25% at 1e-2 and +26% at 1e-4 (`loop/bl_tm_20db_avg`,
  `loop/bl_tm_1e4_avg`). The reset value therefore selects
  the sum form, which meets both; `doc/units/ted.rst` gives both forms'
  figures.
- `telemetry/dr9_uw16_long`, `gateway/dr9_uw16_long`: with a 16-symbol unique
  word at 1 dB over 10^6 symbols no frame is delivered that matches no
  transmitted frame, but 16 and 8 of 489 frames are lost, all by
  header failures or mismatches in the synchronizer (the FLL now stays in
  tracking). The synchronizer refines its frame frequency from the two halves
  of the unique word, which at this length and amplitude leaves too much phase
  error across the 96-symbol header. The gateway run also measures a BER loss
  of 0.210 dB against 0.2 dB (telemetry 0.175 dB), while the
  80,000-symbol `dr9_uw16` runs meet the target (0.162 and 0.153 dB). The rest
  of the loss with a 16-symbol unique word comes from anchoring each frame's
  phase, in the feedforward and the tracking sections, on 16 known symbols;
  using the decoded header as well would cut that noise by a factor of about
  2.6, and was not done.
- `sync/dr9_uw16_amp2048`: the synchronizer's header engine truncates the
  unique-word halves before its frequency cross product, so a 16-symbol unique
  word at 1 dB and the chain's symbol level (rails near 2,000) gives a noisy
  estimate, and 17 of 47 headers fail or mismatch (none at rails of 8,192).
  A common normalization of the halves removes the amplitude dependence, but
  with the present lock gains `telemetry/dr9_uw16` then loses one header in
  40, so it is not in this release.
- Gateway `ctrl_random_8` (and the short-frame dropout case of the random
  test): after a dropout a frame left pending in the synchronizer's check
  engine holds back the first check of the new chain, and
  `a_check_loaded_in_time` fires. Dropping the waiting frames on a stop would
  fix it; not done in this release.
- `sync/dr9_uw16_long_seed2`: the same 480 frames at 1 dB as
  `sync/dr9_uw16_long` with another noise seed lose 4 headers. With a
  16-symbol unique word the per-frame frequency measurement at 1 dB is too
  noisy for the lock gain of 1/32, and an estimate over the decoded header,
  which would be about ten times more accurate, is not built.
- `gateway/qpsk_pilots_p32`, `telemetry/qpsk_pilots_p32`: with 32 data symbols
  between pilot blocks, QPSK at 20 dB, the gateway delivers a frame that matches
  no transmitted frame and 768 bit errors in 3 frames. With 64 symbols
  (`qpsk_pilots_p64`) the gateway passes since the reference table stopped
  numbering the pilots of frames in pull-in. Cause not found; the telemetry runs
  were not rerun on this tree.
- `gateway/ctrl_dropout_16apsk_errors`: noiseless 16APSK at 2.4 Gbaud with one
  dropout. The second frame accepted after re-acquisition carries 47 bit errors,
  and later frames are clean. Every unit boundary agrees with its bit-exact
  model and the equalizer in DD mode gives the same errors, so the specified
  behaviour after a dropout allows them. The errors follow the carrier phase
  jump over the gap (on an earlier tree of this release a dropout of 1,061 or
  1,062 clocks gave them, one of 900, 1,063 or 1,200 clocks none), but not the
  carrier loop gains, the slip
  limit or the FLL shifts, and breaking the feedforward reference chain on the
  dropout, tried outside this tree, leaves them unchanged. With the unit models
  on, the compactor boundary differs from its model at the dropout cycles.
  Cause not found.
- `telemetry/ctrl_dropout_short_frame`: with a data field of 2 symbols, a
  dropout is followed by 14 frames that match no transmitted frame and 2 with a
  wrong structure (an earlier draw of the same case stopped on
  `a_check_loaded_in_time`, see `ctrl_random_8` below). Cause not found.
- `telemetry/impair_all`: with the DC offset, the IQ imbalance, -200 ppm, a
  10 kHz/s ramp and a first-order all-pass channel (coefficient 0.3) the
  noiseless 8PSK MER after lock is 32.4 dB against 38 dB. The telemetry build has
  no equalizer, so the all-pass channel's intersymbol interference stays; the same
  run without the all-pass passes at 43.6 dB (`impair_dc_iq`). The specification
  states no group-delay limit for this build.
- Random seeds that fail: `gateway/ctrl_random_1`, `_2`, `_4` and
  `telemetry/ctrl_random_1`, `_2`, `_4` (CI), and `gateway/ctrl_random_6` to
  `_9`, `_11` to `_13`, `_15`, `_16` and `_18` to `_20` (long lists). The causes
  seen are the issues above: APSK and 8PSK frames with bit errors or matching no
  transmitted frame after a dropout or a step commit in lock (as
  `ctrl_dropout_16apsk_errors`, not analysed seed by seed), pilot spacing 64
  (`_1` of both builds), no frame lock with a 16-symbol unique word
  (`gateway/ctrl_random_9`, `_19`), `a_check_loaded_in_time`
  (`gateway/ctrl_random_8`), 2-symbol data fields after a dropout delivering
  unmatched frames (`_4` of both builds), fewer frames than the bench allows
  for at 37.5 and 47.4 Mbaud with decimation 32 (`gateway/ctrl_random_7`, `_11`,
  not analysed), and a
  port check failure after a long stall in `gateway/ctrl_random_15` (not
  analysed). `ctrl_random_3` passes in both builds and `gateway/ctrl_random_5`,
  `_10` and `_17` pass. The long seeds were measured on the tree before the last
  synchronizer and carrier changes of this release. `gateway/ctrl_random_14` and
  `_21` to `_24` and every telemetry long seed (`_5` to `_24`) were not run to
  the end.
- Synthesis: `rdm_demap_sync` has three failing paths on the measured RTL:
  -572 ps port to port in `rdm_demap_sync_tag`, -414 ps in
  `rdm_demap_sync_fly` (both measured with 833 ps taken at each unit port, not
  yet timed in place), and -65 ps through the frame-length divider of its own
  logic, which takes quasi-static configuration and has no timing exception.
  The search pick (-1,907 ps) is now registered but not re-synthesized.
- The area savings of the area table (narrower matched-filter coefficients,
  CORDIC iterations paired per register stage, and narrower, shared correlator
  trees) are not made.

Weaknesses found by tests or by reading:
- The synchronizer's coherent unique-word check passes a silent window: with
  G and E both zero, G[21:6] * 2^16 >= check_thresh * E[21:6] holds, so checks
  during a fade with valid high count no miss. The search has a non-zero energy
  condition, the check has none. Found by reading the specification while
  writing its model; not tested.
- After a stop of the synchronizer's flywheel the old chain's active check
  frame is skipped by count; a new frame that becomes active before its
  windows end (frames near the minimum length only) would take its place, and
  the skip would eat the new frame's check result. Found by reading, no test.
- The first prediction armed after a search decision is checked with the
  frequency estimate from before that search (the CORDIC has not finished),
  so with a large carrier offset it counts a unique-word miss.
- The feedforward reference chain links the first reference after a dropout to
  the last one before it, and the tracking loop keeps its frequency state across
  the gap. The FLL no longer takes the tracking estimate that spans the gap,
  because the cut of a dropout ends frame lock and sends it to pull-in.
- The DC loop at its reset shift (8) is a notch about 14 kHz wide at
  5.76 GS/s. By arithmetic, not by a run, it takes about 1e-3 of the energy of
  a 37.5 Mbaud signal, which would hold the noiseless MER there near 29 dB,
  below the 45 dB budget (the 38 dB target is stated at 2.4 Gbaud only).
  Software must raise `dc_shift` and `iq_shift` after acquisition, as the front
  end chapter says for the IQ loops; the top-level benches do not.
- The front end's blind IQ estimates settle off zero with no imbalance when the
  carrier phase is static: every frame repeats the same unique word and header,
  whose shaped waveform is not 90-degree symmetric, so the loops settle where
  the data offsets it (about 0.8% in gain and 0.4 degrees in phase in a
  noiseless 32APSK top-level run with short frames and no imbalance). A carrier
  offset turns the phase and averages it out.
- Both AGCs take a vector more than 24 dB below the target as a fade and hold,
  so a signal arriving that far below the target at the present gain is not
  acquired until software overrides the gain. A vector is judged alone, so a
  level well below the target but above the rule can have single vectors taken
  as fades, which only slows the loop.
- The matched filter's multipliers take 16-bit coefficients, while the sets the
  filter design script gives for roll-off 0.05 to 0.35 and sps 2.4 to 4.8 need
  10 to 15 bits by tap index. Narrowing them by index would save about 29% of
  the coefficient bits of the largest unit; it needs a register rule for values
  outside the range and is not done.
- A silent window used to pass the unique-word search (P = E = 0), which during
  a fade started a false frame about every 92 clocks whose references drove the
  FLL far off; the search now requires a non-zero energy, and the carrier
  section rejects references of zero magnitude (`CNT_CARRIER_ZERO_REF`).
- The output buffer is proved only at 4 rows and to bounded depths (16, 14 and
  22 clocks). The commit in lock is proved outside CI to 14 clocks only, which
  does not reach the switch, so its `ted`, `other` and `done` rules are checked
  only in simulation; an induction did not close. The `rdm_ictl` placement
  proof at 16 lanes did not finish in 16 minutes.
- At the specified Doppler rate of 10 kHz/s the derotator frequency moves by less
  than one LSB over an impairment run, so `impair_ramp_reg` and
  `impair_ramp_fll` cannot fail from the ramp itself; `impair_ramp_stress`
  checks the ramp arithmetic with a ramp far beyond the specified rate.
- The front end's IQ estimates settle about 0.8% in gain and 0.4 degrees in phase
  away from the exact correction, also with no imbalance (32APSK, roll-off 0.10).
  The MER after the impairment runs is still 40.4 dB (gateway).
- After a dropout the random test checks a step commit in lock for its completion
  only, because the probe numbers strobes and synchronizer symbols from reset
  and a dropout discards symbols between the two. APSK segments commit their
  own step again instead of a changed one.
- With pilot spacing 32 and the first data symbol off lane 0, a frame of 2,048
  data symbols has 320 beats, not the 257 on which the output buffer chapter
  bases its 256-beat stall budget. That case has no stall test.
- At a 0.05 roll-off the chain's noiseless MER (40.4 to 41.0 dB) is below the
  45 dB fixed-point budget, though above the 38 dB target. Not analysed.
- The FLL with the unique word alone (headers not decoded) cannot reach its
  tracking stage at pilot spacing 1,024 at 6 dB; the estimate is too noisy.
- The mutant draw classifies lines by pattern, so control and data shares are not
  exactly half each. Rows whose lines were reformatted or moved to a split file
  follow them; M04, M13, M22, M26 and M44 left the table because their lines are
  gone, and M51 to M54 were drawn in their place. M111 and M112 left it because
  they do not build.
- Mutants M55 to M132 were drawn over the units whose RTL did not change in this
  release: the demapper, decimator, interpolator, compactor, commit sequencer,
  dropout watchdog, equalizer, RAM wrapper, capture, and the synchronizer and
  carrier parts (correlator, controller, output, search, arctangent, delay,
  frequency, Golay decoder, CORDIC, reciprocal, slope, tag start, tag sum, FLL
  estimator, tracking parts). Fourteen survive their benches and are listed in
  `dv/known_failures.txt`: M59 (demapper metric), M63 and M64 (commit
  sequencer), M74 and M75 (RAM wrapper width padding and simulation-model
  scramble constant), M87, M90, M92 and M99 (synchronizer output count, search
  cut block, search pick and frequency part), M103, M115, M121, M122 and M131
  (carrier CORDIC quadrant at zero, tag start age, FLL estimator accumulator
  width and block flag, tracking unique-word valid in reset). None has a new
  test or an eqy proof yet. The units changed in this release (front end,
  matched filter, derotator, `rdm_ictl`, `rdm_ted`, output buffer, registers,
  `rdm_top`, and the synchronizer and carrier parts that changed) have no new
  rows, and several small parts gave fewer than four candidate lines, so the
  rule of one row per 200 lines and at least four per unit is not met.
- slang 11.0 on this machine has no `--strict-driver-checking`, so slang lint runs
  without it.
- CI: a dry run of `.ci/run` on a clean clone of this release, with an empty
  HOME and compiler cache, passed in 1,781 s, above the 600 s aim and the
  15-minute limit set for it. The unit and top-level runs and the mutants were
  done after about 22 minutes. `make formal` runs its proofs one after another,
  and the output buffer's pad proof and the `rdm_ictl` proofs at 4 lanes take
  most of the rest.
