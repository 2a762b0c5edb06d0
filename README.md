# Rouen-DEMOD

Rouen-DEMOD is a parallel satellite downlink demodulator in SystemVerilog. It takes
L complex 12-bit samples per clock on one clock near 360 MHz, recovers symbol
timing with a parallel Gardner loop that places up to L interpolation instants per
clock, synchronizes to a framed signal, removes the carrier phase from known
symbols, demaps to 6-bit max-log LLRs and streams them out on a 256-bit
AXI4-Stream master. Control and status are on APB4.

Two builds share every RTL file:

| build | top | lanes | sample rate at 360 MHz | symbol rate | extras |
|---|---|---|---|---|---|
| gateway | `rdm_gateway` | 16 | 5.76 GS/s | up to 2.4 Gbaud | T/2 words for the equalizer |
| telemetry | `rdm_telemetry` | 4 | 1.44 GS/s | up to 600 Mbaud | 16-bit soft-symbol stream |

## Block diagram

```
 i_smp (L x 12-bit I/Q)
   |
   v
 rdm_front --> rdm_derot --> rdm_mfilt --+--------------------+
 DC, IQ, AGC   NCO, ramp     49-tap RRC  |                    |
                             in-band AGC v                    v
                                     rdm_ictl ---------> rdm_interp
                                     tau, prefix,  place  8-tap Farrow,
                                     window sum           Horner on mu
                                        ^                     |
                                        | correction          | interpolants
                                        +------ rdm_ted <-----+
                                                Gardner, PI,  |
                                                compensator   v
                                                         rdm_compact
                                                         8-symbol words
                                                              |
                                                              v
 rdm_regs (APB4, shadow and                          rdm_demap_sync
 banked config, counters,                            search, flywheel,
 interrupt)                                          Golay header, tags
                                                              |
                                                              v
                                                      rdm_carrier_ff
                                                      references, delay
                                                      line, phase line
                                                              |
                                                              v
                                                         rdm_demap
                                                      QPSK LLRs, MER
                                                              |
                                                              v
                                          rdm_obuf (LLR) [rdm_obuf (soft), telemetry]
                                                              |
                                                              v
                                                  AXI4-Stream, tuser, tlast
```

## Features

These work in this release and are exercised by the tests named below.

- Front end: DC removal, IQ gain and phase correction and wideband AGC, each with
  freeze and override, every saturation counted.
- Derotator: 32-bit NCO with programmed frequency and Doppler ramp, frequency tag
  on every vector.
- Matched filter: 49-tap symmetric RRC with programmable coefficients and an
  in-band gain loop at its output.
- Timing recovery: parallel prefix placing up to L instants per vector with a
  32-bit fraction, exact lane-boundary handling, a two-part prefix for a rate
  switch at an instant inside a vector (tested in the unit, not yet driven by a
  commit), 8-tap cubic Farrow interpolators evaluated by
  Horner's rule with one multiply per stage, Gardner detector with errors carried
  across vectors, PI loop filter with a delay compensator on the proportional path,
  bounded window sum, lock detector.
- Word compaction to 8-symbol words, T/2 pairs in the gateway.
- Frame synchronizer: differential unique-word search at 8 offsets per word,
  flywheel lock with coherent checks and a miss limit, slip detection, Golay
  (24,12) header decoding with up to 3 corrected errors, per-symbol tags and beat
  counts.
- Carrier feedforward: phase and amplitude references from the unique word and
  pilot blocks through a CORDIC, a fixed delay line in one-port RAM, linear phase
  interpolation with unwrapping, extrapolation without pilots.
- QPSK max-log demapper with noise-variance scaling from the MER estimator.
- Output buffer of 512 beats with whole-frame admission, whole-frame drops, the
  abort flag and AXI4-Stream backpressure; the same buffer serves the telemetry
  soft-symbol stream.
- Registers: APB4 slave with PSLVERR rules, shadow set with commit, two frame
  configuration banks, saturating event counters and a level interrupt. The
  software header is `sw/rdm_regs.h`.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
NumPy and SciPy, and a C compiler. `.ci/run` installs the Python packages and runs
the CI targets on a clean clone.

| command | what it does | where it runs |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything -Werror` on both builds | CI |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net | CI |
| `make test` | every unit testbench and the top-level tests of both builds | CI |
| `make mutants` | the 30 mutants of the table in `dv/mutants/mutants.tsv` | CI |
| `make test-long` | the 10^9-sample strobe count, the 10^8-sample window-sum bound, the BER sweep and the long timing run | outside CI |
| `make test-<unit>` | one unit testbench, for example `make test-ictl` | by hand |

The test command is `make test`. A run passes when it exits 0 and prints
`TEST PASSED`. Runs listed in `dv/known_failures.txt` are known failures: they are
reported but do not fail the target, and each one is in the known-issues list
below.

## Repository

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists `gateway.f` and `telemetry.f` |
| `doc/` | specification (`architecture.rst` with the unit chapters), interface and register map (`interface.rst`), design review (`design_review.rst`), test plan (`test_plan.rst`) |
| `dv/unit/` | unit testbenches |
| `dv/top/` | top-level testbenches of both builds |
| `dv/model/` | C reference model over DPI: channel, frame builder, fixed-point and floating-point receivers |
| `dv/mutants/` | mutant table and the scripts that draw and run it |
| `scripts/` | generators of the constant tables (Farrow branches, phasors, reciprocals) and the timing-loop analysis |
| `sw/` | register header |
| `syn/` | elaboration script |

## Measured results

Each figure below was printed by the run named, through the make target named.
Targets are those of the requirements. Nothing has been synthesized, placed or
timed, so there is no area or clock figure.

| figure | target | measured | make target (run) |
|---|---|---|---|
| RMS timing error after lock, QPSK, 20 dB, B_L*T 1e-3, loop testbench with an ideal interpolator, gateway | at most 1% of T | 0.27% to 0.36% of T (0 to 200 ppm) | `make test-loop` (`jit_gw_*`) |
| same, telemetry | at most 1% of T | 0.50% to 0.54% of T | `make test-loop` (`jit_tm_*`) |
| mean timing error at 200 ppm, 2.4 Gbaud, B_L*T 1e-2 and 1e-3 | under 0.1% of T | -0.006% and -0.029% of T | `make test-loop` (`ppm200`) |
| lock at 2.4 Gbaud, B_L*T 1e-2, K off by +25% and -25% | locks, no sustained oscillation | locks in 1,133 and 733 symbols, RMS error after lock 1.13% and 2.09% of T, no oscillation | `make test-loop` (`lock_k25`) |
| measured B_L*T against 1e-2 programmed, gateway, 20 dB and 6 dB with one register set | within 20% | -0.9% and +6.1% | `make test-loop` (`bl_20db`, `bl_6db`) |
| measured B_L*T against 1e-2 programmed, telemetry, 20 dB | within 20% | +36.8% (known issue) | `make test-loop` (`bl_tm_20db`) |
| strobe count over 10^9 samples against samples / 2H | within one symbol | 0.32 symbols | `make test-long` (`ictl/strobe_count_1e9`) |
| window-sum bound over 10^8 samples at 200 ppm | assertion holds | holds, largest W below 2^29 | `make test-long` (`ictl/wsum_bound_1e8`) |
| Farrow interpolation error on a raised-cosine QPSK signal at sps 2.4, 3.3, 4.8, fixed-point path | none stated | -67.9, -69.5, -69.7 dB | `make test-interp` (`acc24_*`, `acc33_*`, `acc48_*`) |
| every symbol yields one detector error at sps 2.4, 3.3, 4.8, both builds | exactly one | exactly one | `make test-ted` (`symbols`) |
| RMS timing error after lock, whole chain, QPSK, 20 dB, B_L*T 1e-3, 100 ppm, against the channel's true delay | at most 1% of T | 0.559% of T (telemetry), 0.391% of T (gateway) | `make test-top` (`timing`) |
| same at 200 ppm, 10^6 symbols (telemetry) and 4 x 10^6 (gateway) | at most 1% of T | 0.581% of T (telemetry), 0.399% of T (gateway) | `make test-long` (`timing_long`) |
| uncoded QPSK BER against theory at 2 and 6 dB, 32-symbol unique word | within 0.2 dB | 0.073 and 0.166 dB (telemetry), 0.060 and 0.131 dB (gateway) | `make test-top` (`ber_short`) |
| uncoded QPSK BER against theory at 1 to 8 dB, 10^6 symbols per point, 32-symbol unique word | within 0.2 dB | 0.209 dB at 1 dB, 0.129 to 0.172 dB at 2 to 8 dB (telemetry); 0.204 dB at 1 dB, 0.127 to 0.167 dB (gateway) | `make test-long` (`ber_sweep`) |
| frames lost in lock at 1 dB over 10^6 symbols, unique word of 64, 32 and 16 symbols | none | 0, 0 and 25 (telemetry); 0, 0 and 37 (gateway), of about 489 | `make test-long` (`dr9_uw64_long`, `dr9_long`, `dr9_uw16_long`) |
| long output stall, whole frames dropped and counted, none partial | drops equal missing frames | 5 dropped, 5 missing (telemetry); 6 and 6 (gateway) | `make test-top` (`backpressure`) |

Not measured in this release: the noiseless 32APSK MER (no APSK demapper or
equalizer yet), the timing and carrier lock time from 1% carrier offset (no FLL
yet), and the 37.5 Mbaud cases (no decimator yet).

## Known issues

Each line is a feature not built yet, a failing run, a missed target or a
weakness found by a test or by reading, with its reason. Failing runs are listed
in `dv/known_failures.txt` so that they are reported without failing CI.

Not built yet:
- Decimator (`rdm_decim`). Without it only symbol rates with 2.4 to 4.8 samples
  per symbol at the full sample rate work, so 37.5 Mbaud and the DR10 case at that
  rate cannot be run.
- Frequency-locked loop. The derotator's steering input is tied to zero in
  `rdm_top`, so there is no carrier frequency pull-in and no lock-time figure.
- Tracking section of the carrier recovery (decision-directed PLL, cycle-slip
  detection at the unique word).
- Equalizer (`rdm_eq`). The gateway passes the on-time points of its T/2 words
  straight to the demapper.
- 8PSK, 16APSK and 32APSK demapping. Every data symbol is demapped as QPSK
  whatever the modulation in its bank, and the APSK ring registers have no effect.
- Capture buffer. Its APB window answers with PSLVERR.
- Dropout watchdog (design review DR8 and R1). A frame whose beats stop early
  keeps the output buffer waiting for it, and later frames are dropped until
  reset.
- Frame-boundary commit scheduling (DR6 and R4). In frame lock a commit stays
  pending until lock is lost, and the rate-switch inputs of `rdm_ictl` are tied
  off in `rdm_top`.
- `make pnr`, `make synth`, coverage and formal targets. No clock, area or
  routing figure exists, and the one-multiply-or-one-add stage budget was checked
  by reading the RTL only.

Failing runs and missed targets:
- `loop/bl_tm_20db`: in the telemetry build the measured B_L*T at 1e-2
  programmed is 37% high against the 20% limit. The equal weighting of detector
  errors that fixed the telemetry jitter changed this figure, and its cause is
  not found.
- `sync/slip_twice`: when two consecutive frames slip the same way, the second
  frame's check was armed before the first slip was decided, so that frame is
  counted as a unique-word miss instead of a slip.
- `telemetry/ber_sweep`, `gateway/ber_sweep`, `telemetry/dr9_long`,
  `gateway/dr9_long` (outside CI): with a 32-symbol unique word and no pilots
  the BER loss at 1 dB is 0.209 dB (telemetry) and 0.204 dB (gateway) against the
  0.2 dB target. No frame is lost. The phase anchor of each frame comes from its
  unique word alone.
- `telemetry/dr9_uw16`, `gateway/dr9_uw16` and the long versions,
  `sync/dr9_uw16_long`: with a 16-symbol unique word at 1 dB in lock the BER loss
  is 0.27 to 0.32 dB, and over 10^6 symbols 25 (telemetry) and 37 (gateway) of
  about 489 frames are lost, against the design review's DR9. The unit run fails
  on one unique-word miss, which its model does not allow for although a miss
  loses no frame.
- Mutant M12 survives: no synchronizer test cancels a frame decision before its
  frame is applied. Mutants M03 and M18 are waived as equivalent, with the
  reasons in `dv/mutants/waivers.tsv`.

Weaknesses found by tests or by reading:
- The detector sums the errors of a vector and the loop gains are scaled by the
  nominal symbols per vector, instead of dividing by the count through a
  reciprocal table. Dividing per vector weighted the vectors unequally and raised
  the telemetry jitter at B_L*T 1e-3 above 1% of T.
- The `kdet` register is stored but not used by the hardware. The compensator's
  gain product is the signed-digit field `comp_sd`.
- At B_L*T 1e-2 the loop analysis gives a bandwidth that moves from -40% to +67%
  for a detector gain 25% low or high, so the 20% bandwidth target relies on the
  in-band gain control holding the level closely.
- Pilot blocks are 32 identical symbols. With a static carrier they have a mean
  that the front end's DC loop removes from every symbol, which costs BER with
  pilots on unless software freezes or slows the DC loop after acquisition.
- Without pilots each frame's phase anchor comes from one unique word, which
  costs BER at low Es/N0 with short unique words.
- The noise-variance estimate saturates below about -6 dB and that saturation is
  not counted.
- The MER window is limited to 2^3 to 2^16 symbols.
- The output buffer starts every frame on an even beat slot and can lose one slot
  per frame. Back-to-back 256-beat stalls can drop frames.
- The compactor is not flushed on an input gap, so the last symbols before a gap
  wait for the next ones.
- The synchronizer samples the bank bit about one frame ahead of the frame start,
  and two commits within one frame time can overwrite a bank still in use.
- With a 16-symbol unique word at low Es/N0 the frequency refinement can leave
  enough error that a found frame's header fails.
- The matched-filter coefficients that the top-level tests program are a plain
  truncated RRC with about -29 dB of intersymbol interference at roll-off 0.10,
  which would limit the 38 dB MER target.
- The mutant draw gave 19 control and 11 data lines rather than half each,
  because the draw classifies lines by pattern.
- slang 11.0 on this machine has no `--strict-driver-checking`, so slang lint runs
  without it.
