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
  32-bit fraction, exact lane-boundary handling, rate switches at an instant inside
  a vector by a two-part prefix, 8-tap cubic Farrow interpolators evaluated by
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
| `doc/` | specification (`architecture.rst` with the unit chapters), interface and register map (`interface.rst`), design review (`design_review.rst`) |
| `dv/unit/` | unit testbenches |
| `dv/top/` | top-level testbenches of both builds |
| `dv/model/` | C reference model over DPI: channel, frame builder, fixed-point and floating-point receivers |
| `dv/mutants/` | mutant table and the scripts that draw and run it |
| `scripts/` | generators of the constant tables (Farrow branches, phasors, reciprocals) and the timing-loop analysis |
| `sw/` | register header |
| `syn/` | elaboration script |

## Measured results

MEASURED_RESULTS

## Known issues

KNOWN_ISSUES
