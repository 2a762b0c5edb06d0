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
                   L-1, clamps, rate switch inside a vector and at its first instant, strobe
                   count, window-sum bound
``interp``         bit-exact interpolants, mu 0 and near 1, window edges, accuracy against a
                   band-limited signal at sps 2.4, 3.3 and 4.8, fixed latency, valid gaps
``ted``            one error per symbol at sps 2.4, 3.3 and 4.8, loop filter, hold, clear,
                   saturation and lock detector against a model
``loop``           closed loop of ``rdm_ictl`` and ``rdm_ted`` with an ideal interpolator:
                   lock with K off by 25%, mean and RMS timing error, measured B_L*T
``compact``        pairing, order and packing over random counts and parities, buffer bound
``frontend``       DC, IQ and AGC loops, freeze and override, derotation and ramp, matched
                   filter impulse response, saturation counts
``sync``           Golay decoding, search, lock, misses, loss of lock, slips, header failure
                   and mismatch, unique words of 16 to 64 symbols, pilots, noise, reset
``carrier``        phase references, interpolation, extrapolation without pilots, the DR12
                   frame, mixed pilot spacing, saturation, reset
``demap``          QPSK LLRs and packing, noise-variance override, MER windows, mixed fields
``obuf``           random and long ``tready`` stalls, admission and whole-frame drops, abort,
                   reset, AXI4-Stream stability
``regs``           reset values and access types against the software header, PSLVERR cases,
                   PREADY in reset, commit and bank flip, counters, interrupt
``ram``            the ASAP7 macro tiling of the RAM wrapper
=================  ==========================================================================

Top-level tests
---------------

Both builds run the same tests. Unit boundaries from the front end to the
compactor, the demapper and the output buffer are compared with the bit-exact
model on every clock. The synchronizer and the carrier section are checked at
their tags, beat counts and at the LLR port.

=================  ==========================================================================
run                checks
=================  ==========================================================================
``reset``          PREADY and ``tvalid`` low in reset, an access and a sample in the first
                   cycle after reset, reset in mid-traffic and re-acquisition
``qpsk``           frames end to end with valid gaps, LLR signs against the sent bits
``qpsk_pilots``    the same with pilot blocks
``backpressure``   random and 256-beat stalls without drops, longer stalls with whole-frame
                   drops counted and no partial frame
``timing``         RMS timing error after lock against the channel's true delay
``ber_short``      BER against theory at two points
``qpsk_uw16``      acquisition and clean frames with a 16-symbol unique word
``dr9_uw*``        frames in lock at 1 dB with unique words of 16, 32 and 64 symbols
=================  ==========================================================================

The long runs, outside CI, are the BER sweep from 1 to 8 dB with 10^6 symbols
per point, the long timing run, the long DR9 runs, and the 10^9-sample strobe
count and 10^8-sample window-sum bound of ``rdm_ictl``.

Planned cases for parts not yet built
-------------------------------------

=====================================================  ==================================
case                                                   part
=====================================================  ==================================
dropout while the previous frame is still in the       dropout watchdog
carrier delay line: that frame leaves whole, the
frame being received is dropped or zero-filled with
the abort flag, and no reservation stays open
dropout in mid-frame after 100 beats have left         dropout watchdog
signal fade with valid high, then recovery: the        equalizer
equalizer returns to CMA and its output is checked
at the tagged unique word
commit requested shortly before a frame start and      commit scheduling
with frames shorter than the upstream latency: all
units switch at one frame start
rate and derotator-offset commits in lock at 2.4       commit scheduling
Gbaud and 37.5 Mbaud, no symbol lost or duplicated
modulation commit with a frame length of 4 mod 8       APSK and 8PSK demappers
lock within 20,000 symbols at 6 dB from 1% carrier     frequency-locked loop
offset and 200 ppm, then no slip over 10^6 symbols
32APSK, no pilots, 20 dB, residual frequency: MER      APSK demapper, tracking loop
and no slip over 100 frames; the DR12 frame's MER
noiseless MER at 32APSK, roll-off 0.10, 200 ppm        APSK demapper, equalizer
measured B_L*T at 37.5 Mbaud, 6 and 20 dB              decimator
=====================================================  ==================================
