// carrier acquisition and fades, included by rdm_tb_ctrl.svh

localparam logic [15:0] ADDR_CARRIER_EST = 16'h0128;

// FLL_FREQ_EST as a signed per-sample frequency
task automatic ctl_fll_freq(output longint freq);
  logic [31:0] value;
  apb.read(REG_FLL_FREQ_EST, value);
  freq = longint'(signed'(value));
endtask

// pull-in estimates and stage changes in the log of the acquisition runs
bit ctl_fll_trace;

always @(posedge clk) begin
  if (ctl_fll_trace && u_dut.u_top.u_carrier.u_fll.est_use)
    $display("fll: estimate %0d at %.0f symbols, %s stage", u_dut.u_top.u_carrier.u_fll.est,
             input_symbols(), u_dut.u_top.u_carrier.u_fll.o_interp_en ? "tracking" : "pull-in");
  if (ctl_fll_trace && u_dut.u_top.u_carrier.u_fll.o_evt.stage_change)
    $display("fll: %s stage from %.0f symbols", u_dut.u_top.u_carrier.u_fll.o_interp_en ?
             "tracking" : "pull-in", input_symbols());
end

// channel symbols from the first input sample, the count in which the lock target is stated
function automatic real ctl_acquire_symbols();
  return input_symbols() - rdm_dpi_symbols_at(0.0);
endfunction

// Lock points from LOCK and FLL_STATE read back to back, as software polls them. A point is the
// symbol count from the first input sample once both reads that first saw the lock have
// returned. It is late by at most one poll and never earlier than the samples that saw the lock.
// A lock that is lost clears its point. With stop_held the search ends once both are held.
real ctl_poll_symbols;

task automatic ctl_poll_lock(real until_symbols, bit stop_held, output bit held);
  logic [31:0] lock, fll;
  bit timing_was, carrier_was;
  real now, last;
  timing_lock_at = -1.0;
  carrier_lock_at = -1.0;
  timing_was = 1'b0;
  carrier_was = 1'b0;
  held = 1'b0;
  ctl_poll_symbols = 0.0;
  last = ctl_acquire_symbols();
  while (!(stop_held && held) && ctl_acquire_symbols() < until_symbols) begin
    bit timing_now, carrier_now;
    apb.read(REG_LOCK, lock);
    apb.read(REG_FLL_STATE, fll);
    now = ctl_acquire_symbols();
    timing_now = lock[0];
    carrier_now = lock[1] && fll[1];
    if (timing_now && !timing_was) timing_lock_at = now;
    if (!timing_now) timing_lock_at = -1.0;
    if (carrier_now && !carrier_was) carrier_lock_at = now;
    if (!carrier_now) carrier_lock_at = -1.0;
    timing_was = timing_now;
    carrier_was = carrier_now;
    held = timing_now && carrier_now;
    if (now - last > ctl_poll_symbols) ctl_poll_symbols = now - last;
    last = now;
  end

  // the count starts at the first sample that the block took after reset
  $display("%s: lock polled every %.1f symbols at most, from channel sample %0d", run_name,
           ctl_poll_symbols, first_sample);
  if (first_sample != 0)
    fail($sformatf("acquisition: the block took its first vector at channel sample %0d, not 0",
                   first_sample));
endtask

// the frame, channel and FLL programming of the acquisition target, so that no run line can
// move a run outside the stated conditions
task automatic ctl_check_target(real sps, real ppm, real cfo);
  logic [31:0] gain, interp_limit;
  if (uw_len != 32 || data_len != 2048 || pilot_en != 1 || pilot_code != 31
      || modulation != int'(MOD_QPSK) || esn0_db != 6.0 || ctl_stages != 0)
    fail("run setup: acquisition runs take QPSK, UW 32, data 2,048, pilots every 1,024 at 6 dB without decimation");
  if (sps < 2.40 - 1e-9 || sps > 3.20 + 1e-9)
    fail($sformatf("run setup: %.4f samples per symbol, outside 2.40 to 3.20", sps));
  if (rolloff < 0.20 - 1e-9 || rolloff > 0.35 + 1e-9)
    fail($sformatf("run setup: roll-off %.4f, outside 0.20 to 0.35", rolloff));
  if (ppm != 200.0 && ppm != -200.0)
    fail($sformatf("run setup: symbol-clock offset %.1f ppm, not 200 ppm of either sign", ppm));
  if (cfo != 0.01 && cfo != -0.01)
    fail($sformatf("run setup: carrier offset %.4f of the symbol rate, not 1%% of either sign", cfo));
  apb.read(REG_FLL_GAIN, gain);
  apb.read(REG_FLL_LIMIT, interp_limit);
  $display("%s: FLL_GAIN pull_shift %0d track_shift %0d, FLL_LIMIT %0d", run_name, gain[4:0],
           gain[12:8], interp_limit[15:0]);
  if (gain[4:0] != 5'd5 || gain[12:8] != 5'd8 || interp_limit[15:0] != 16'd606)
    fail("run setup: acquisition runs take FLL_GAIN pull_shift 5 and track_shift 8 and FLL_LIMIT 606");
endtask

// one line of the acquisition sweep, with the lock points against the target
function automatic void ctl_sweep_line(real sps, real ppm, real cfo, real limit);
  string verdict;
  verdict = "missed";
  if (timing_lock_at >= 0.0 && timing_lock_at <= limit && carrier_lock_at >= 0.0
      && carrier_lock_at <= limit)
    verdict = "met";
  $display("sweep: sps %.2f roll-off %.2f ppm %s%0d cfo %s%.2f%% timing %s carrier %s target %.0f %s",
           sps, rolloff, ppm < 0.0 ? "-" : "+", int'(ppm < 0.0 ? -ppm : ppm), cfo < 0.0 ? "-" : "+",
           100.0 * (cfo < 0.0 ? -cfo : cfo),
           timing_lock_at < 0.0 ? "none" : $sformatf("%.0f", timing_lock_at),
           carrier_lock_at < 0.0 ? "none" : $sformatf("%.0f", carrier_lock_at), limit, verdict);
endfunction

// lock from reset on one channel of the acquisition target, counted from the first input sample
task automatic ctl_test_acquire();
  real baud, limit, ppm, cfo, coarse, ramp_hz, rate;
  int ramp;
  bit held, coarse_set, terms;
  logic [31:0] lock, gain, interp_limit, state;
  baud  = LANES == TM_LANES ? 600.0 : 2400.0;
  limit = 20000.0;
  ppm = 0.0;
  cfo = 0.0;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("ppm=%f", ppm));
  void'($value$plusargs("cfo=%f", cfo));
  ctl_acquire_terms(baud * 1e6, coarse_set, coarse, ramp, ramp_hz, rate);
  terms = coarse_set || ramp != 0;
  ctl_fll_trace = 1'b1;
  if (coarse_set) smp.hold_low = 1'b1;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  if (coarse_set) ctl_acquire_coarse(coarse);
  $display("%s: roll-off %.2f", run_name, rolloff);
  // runs with the derotator's own terms leave the target's channel to the loop on purpose
  if (terms) begin
    apb.read(REG_FLL_GAIN, gain);
    apb.read(REG_FLL_LIMIT, interp_limit);
    $display("%s: FLL_GAIN pull_shift %0d track_shift %0d, FLL_LIMIT %0d", run_name, gain[4:0],
             gain[12:8], interp_limit);
  end else begin
    ctl_check_target(ctl_sps, ppm, cfo);
  end
  ctl_poll_lock(2.0 * limit, 1'b0, held);
  check_lock_points("acquisition", limit);
  ctl_sweep_line(ctl_sps, ppm, cfo, limit);

  // the lock holds, with the frames after it delivered and none aborted
  rdm_dpi_sb_restart();
  ctl_wait_frames(4);
  check_delivered("after lock", 3);
  if (rdm_dpi_sb_get("aborted") != 0)
    fail($sformatf("acquisition: %0d frames after lock left aborted", rdm_dpi_sb_get("aborted")));
  apb.read(REG_LOCK, lock);
  apb.read(REG_FLL_STATE, state);
  if (!lock[0] || !lock[1])
    fail($sformatf("acquisition: lock lost after the lock point, LOCK 0x%08h", lock));
  if (!state[1]) fail($sformatf("FLL left the tracking stage after lock, FLL_STATE 0x%08h", state));
  if (terms) ctl_acquire_applied(cfo, rate, interp_limit);
endtask

// The derotator's own terms of an acquisition run. +derot_cfo, a fraction of the symbol rate, is
// written to DEROT_FREQ before the converter starts. +ramp_hz (Hz/s) or +ramp (register steps,
// the channel then matching the register exactly) is a Doppler rate in the channel, and
// +ramp_reg also programs it into DEROT_RAMP with ramp_en.
task automatic ctl_acquire_terms(real baud_hz, output bit coarse_set, output real coarse,
                                 output int ramp, output real ramp_hz, output real rate);
  real fs;
  coarse = 0.0;
  ramp = 0;
  ramp_hz = 0.0;
  coarse_set = $value$plusargs("derot_cfo=%f", coarse);
  void'($value$plusargs("ramp=%d", ramp));
  void'($value$plusargs("ramp_hz=%f", ramp_hz));

  // ramp = round(r L 2^56 / fs^2) (derotator chapter, Register fields)
  fs = CTL_CLOCK_HZ * real'(LANES);
  if (ramp != 0) ramp_hz = real'(ramp) * fs * fs / (real'(LANES) * 2.0 ** 56);
  else ramp = int'(ramp_hz * real'(LANES) * 2.0 ** 56 / (fs * fs));
  rate = ramp_hz / (baud_hz * baud_hz);
  rdm_dpi_chan_set("cfo_rate", rate);
  if ($test$plusargs("ramp_reg")) ctl_ramp = ramp;
  if (coarse_set || ramp != 0)
    $display("%s: DEROT_FREQ %s, Doppler rate %.4g Hz/s (%.3e cycles per symbol squared, DEROT_RAMP %0d, %s)",
             run_name, coarse_set ? $sformatf("%.4f of the symbol rate", coarse) : "0", ramp_hz, rate,
             ramp, $test$plusargs("ramp_reg") ? "ramp_en" : "off");
endtask

// DEROT_FREQ committed while the converter is held, so that the first sample already sees it
task automatic ctl_acquire_coarse(real coarse);
  bit ok;
  longint freq;
  freq = longint'(coarse / ctl_sps * 4294967296.0);
  apb.write(REG_DEROT_FREQ, 32'(freq));
  ctl_commit_wait(4000, ok);
  if (!ok) fail("acquisition: the commit of DEROT_FREQ did not complete before the converter started");
  $display("%s: DEROT_FREQ 0x%08h (%0d) before the converter starts", run_name, 32'(freq), freq);
  smp.hold_low = 1'b0;
endtask

// the applied frequency after lock against the channel's, within one interp_limit
task automatic ctl_acquire_applied(real cfo, real rate, logic [31:0] interp_limit);
  logic [31:0] applied, slips;
  longint loop, channel, bound, distance;
  apb.read(ADDR_DEROT_FREQ_EST, applied);
  ctl_fll_freq(loop);
  channel = longint'((cfo + rate * rdm_dpi_symbols_at(real'(rdm_dpi_samples()))) / ctl_sps
                     * 4294967296.0);
  bound = longint'(real'(interp_limit) * 1024.0 / ctl_sps);
  distance = ctl_fade_distance(longint'(signed'(applied)), channel);
  read_counter(CNT_TRACK_SLIP, slips);
  $display("%s: applied frequency %0d (F %0d), channel %0d, %0d away (bound %0d)", run_name,
           longint'(signed'(applied)), loop, channel, distance, bound);
  $display("%s: after lock %0d frames aborted, %0d cycle slips since reset", run_name,
           rdm_dpi_sb_get("aborted"), slips);
  if (distance > bound)
    fail($sformatf("acquisition: applied frequency %0d away from the channel's, bound %0d", distance,
                   bound));
endtask

// A fade lasts exactly +fade_cycles clocks. The reads made in it start every 64 clocks and stop
// 16 clocks before the end to leave room for the last ones, and a fade that overruns fails.
task automatic ctl_fade_until(longint start, longint clocks);
  while (cycle - start < clocks) @(posedge clk);
endtask

function automatic void ctl_fade_length(longint start, int fade);
  if (cycle - start != longint'(fade))
    fail($sformatf("fade: the signal came back after %0d clocks, not %0d", cycle - start, fade));
endfunction

// The signal fades to zero samples with valid high while the loop tracks, and comes back.
// F must stay within one interp_limit of its value before the fade, and clean frames must
// follow within the acquisition bound.
task automatic ctl_test_fade_silent();
  real baud, limit;
  int fade;
  longint held, freq, worst, bound, fade_start;
  logic [31:0] state, interp_limit;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  fade = 40000;
  limit = 20000.0;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("fade_cycles=%d", fade));
  obuf_check_on = 1'b0;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  ctl_frames(4, limit);

  // tracking before the fade
  for (int i = 0; i < 400; i++) begin
    apb.read(REG_FLL_STATE, state);
    if (state[0]) break;
    repeat (64) @(posedge clk);
  end
  if (!state[0]) fail($sformatf("fade: FLL not tracking before the fade, FLL_STATE 0x%08h", state));
  ctl_wait_frames(2);
  apb.read(REG_FLL_LIMIT, interp_limit);
  apb.read(ADDR_CARRIER_EST, state);
  $display("fade: known symbols at amplitude %0d (CARRIER_EST.AMP) before the fade", state[31:16]);
  ctl_fll_freq(held);

  // one interp_limit in 2^-22 cycle per symbol, as F in 2^-32 cycle per sample
  bound = longint'(real'(interp_limit) * 1024.0 / ctl_sps);
  worst = 0;
  ctl_fll_trace = 1'b1;
  fade_start = cycle;
  rdm_dpi_fade(0.0);
  for (longint c = 64; c <= fade - 16; c += 64) begin
    ctl_fade_until(fade_start, c);
    ctl_fll_freq(freq);
    if (freq - held > worst) worst = freq - held;
    if (held - freq > worst) worst = held - freq;
  end
  ctl_fade_until(fade_start, fade);
  ctl_fade_length(fade_start, fade);
  rdm_dpi_fade(1.0);
  apb.read(REG_FLL_STATE, state);
  $display("fade of %0d clocks: F 0x%08h before, furthest %0d away (bound %0d), FLL_STATE 0x%08h at the end",
           fade, 32'(held), worst, bound, state);
  if (worst > bound) fail($sformatf("fade: F moved by %0d during the fade, bound %0d", worst, bound));

  // clean frames begun after the fade, within the acquisition bound
  rdm_dpi_sb_restart();
  ctl_frames_after_gap(4, limit);
  if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0)
    fail("fade: a frame after the fade is spliced or damaged");
endtask

// scoreboard kinds of closed frames
localparam int FADE_CLOSED_CLEAN = 0;
localparam int FADE_CLOSED_BIT_ERRORS = 1;
localparam int FADE_CLOSED_ABORTED = 2;

// frames closed at the port from the end of a fade, read at every poll because the scoreboard
// keeps only the last 64
longint ctl_fade_closed;
longint ctl_fade_kinds[5];
bit ctl_fade_clean[longint];
longint ctl_fade_other[$];
int ctl_fade_other_kind[$];

// bit errors of each frame that leaves matched with errors, by transmitted frame number
// A frame closes on its last beat and one beat leaves per clock, so the growth of the error
// total between two falling edges belongs to the one frame closed in that clock.
bit ctl_fade_watch;
longint ctl_fade_seen;
longint ctl_fade_errors_at;
longint ctl_fade_errors[longint];

always @(negedge clk) begin
  if (ctl_fade_watch) begin
    longint total;
    total = rdm_dpi_sb_get("bit_errors");
    while (ctl_fade_seen < rdm_dpi_sb_closed()) begin
      if (rdm_dpi_sb_closed_kind(ctl_fade_seen) == FADE_CLOSED_BIT_ERRORS)
        ctl_fade_errors[rdm_dpi_sb_closed_number(ctl_fade_seen)] = total - ctl_fade_errors_at;
      ctl_fade_seen++;
    end
    ctl_fade_errors_at = total;
  end
end

function automatic void ctl_fade_drain();
  while (ctl_fade_closed < rdm_dpi_sb_closed()) begin
    int kind;
    longint number;
    kind = rdm_dpi_sb_closed_kind(ctl_fade_closed);
    number = rdm_dpi_sb_closed_number(ctl_fade_closed);
    if (kind < 0 || kind > 4) begin
      fail("fade: a closed frame fell out of the scoreboard's history");
    end else begin
      ctl_fade_kinds[kind]++;
      if (kind == FADE_CLOSED_CLEAN) begin
        ctl_fade_clean[number] = 1'b1;
      end else begin
        ctl_fade_other.push_back(number);
        ctl_fade_other_kind.push_back(kind);
      end
    end
    ctl_fade_closed++;
  end
endfunction

task automatic ctl_fade_gains(string when);
  logic [31:0] front, inband;
  apb.read(ADDR_FRONT_AGC_EST, front);
  apb.read(ADDR_MFILT_GAIN_EST, inband);
  $display("fade: front-end gain %0d, in-band gain %0d %s", front[15:0], inband[15:0], when);
endtask

task automatic ctl_fade_track_freq(longint held, inout longint worst);
  longint freq;
  ctl_fll_freq(freq);
  if (freq - held > worst) worst = freq - held;
  if (held - freq > worst) worst = held - freq;
endtask

function automatic longint ctl_fade_distance(longint a, longint b);
  return a > b ? a - b : b - a;
endfunction

// a judged frame leaves clean, or matched with bit errors where the channel makes them
function automatic bit ctl_fade_good(longint number, bit allow_errors);
  return ctl_fade_clean.exists(number) || (allow_errors && ctl_fade_errors.exists(number));
endfunction

// +fade_mute takes the noise down with the signal, so the fade is silent at any Es/N0, and
// +fade_dropout holds the input valid low instead, with the samples of that time lost as on a
// real link
bit ctl_fade_gap;

always @(negedge clk) begin
  if (ctl_fade_gap) begin
    for (int l = 0; l < LANES; l++) begin
      int re, im;
      rdm_dpi_sample(re, im);
    end
  end
end

task automatic ctl_fade_begin();
  if ($test$plusargs("fade_dropout")) begin
    smp.hold_low = 1'b1;
    ctl_fade_gap = 1'b1;
  end else begin
    rdm_dpi_fade(0.0);
  end
  if ($test$plusargs("fade_mute")) rdm_dpi_level_set(0.0);
endtask

task automatic ctl_fade_end();
  rdm_dpi_fade(1.0);
  rdm_dpi_level_set(1.0);
  smp.hold_low = 1'b0;
  ctl_fade_gap = 1'b0;
endtask

// The signal fades with valid high while the FLL tracks, with the channel noise kept on below
// Es/N0 99 dB, and comes back. F must stay within one interp_limit of its value before the fade,
// during the fade and through the recovery. Timing and frame lock must be held or regained, with
// pilot interpolation on, within the acquisition bound from the end of the fade, and every frame
// that the channel begins from the bound past that lock on must leave clean. F must end within
// one interp_limit of its value before the fade and, with +cfo, of the channel's offset.
//
// Where the uncoded QPSK BER at the run's Es/N0 gives bit errors in the judged frames (10 dB),
// those frames must leave matched and without the abort flag, with no more bit errors in all
// than the theory BER 0.2 dB below the run's Es/N0 gives, plus four standard deviations and two.
//
// +recovery_limits widens the bound on F during the recovery only. After the fade the loop is
// in pull-in, where each estimate moves F by its noise times the pull-in gain, and the carrier
// chapter's recheck takes an estimate below two interp_limit as a carrier that has not moved.
//
// With +jump the carrier steps by that fraction of the symbol rate once frame lock has gone in
// the fade, made by a step of DEROT_FREQ committed out of lock. F must then end within one
// interp_limit of its value before the fade less the step, and every frame closed from the start
// of the fade must leave clean or aborted, because frames before a confirmed frequency are closed
// (carrier chapter, Frames before a confirmed frequency). Where the channel makes bit errors, a
// frame may instead leave matched with at most one frame's share of the bound above.
task automatic ctl_test_fade_bound();
  real baud, limit, fade_end, timing_at, carrier_at, lock_at, clean_from, jump, recovery_limits, cfo;
  real expected_errors, allowed_errors, frame_allowed;
  int fade, frames;
  longint held, target, worst_fade, worst_after, bound, first_clean, judged, deadline, structure;
  longint step, freq, judged_errors, fade_start;
  bit timing_was, carrier_was, jumped, allow_errors, ok;
  logic [31:0] state, lock, lock_was, interp_limit, integ, derot;
  string judged_as, closed_from;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  fade = 40000;
  limit = 20000.0;
  frames = 4;
  jump = 0.0;
  recovery_limits = 1.0;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("fade_cycles=%d", fade));
  void'($value$plusargs("clean_frames=%d", frames));
  void'($value$plusargs("jump=%f", jump));
  void'($value$plusargs("recovery_limits=%f", recovery_limits));
  obuf_check_on = 1'b0;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  ctl_frames(4, limit);

  // tracking before the fade
  for (int i = 0; i < 400; i++) begin
    apb.read(REG_FLL_STATE, state);
    if (state[0]) break;
    repeat (64) @(posedge clk);
  end
  if (!state[0]) fail($sformatf("fade: FLL not tracking before the fade, FLL_STATE 0x%08h", state));
  ctl_wait_frames(2);
  apb.read(REG_FLL_LIMIT, interp_limit);
  apb.read(ADDR_CARRIER_EST, state);
  apb.read(REG_TED_INTEG_LO, integ);
  $display("fade: known symbols at amplitude %0d (CARRIER_EST.AMP), timing integrator 0x%08h before the fade",
           state[31:16], integ);
  ctl_fade_gains("before the fade");
  ctl_fll_freq(held);
  structure = longint'(rdm_dpi_sb_get("structure_errors"));

  // judged bit errors from the uncoded QPSK BER
  allow_errors = 1'b0;
  expected_errors = 0.0;
  allowed_errors = 0.0;
  frame_allowed = 0.0;
  if (esn0_db < 99.0) begin
    expected_errors = real'(frames) * real'(data_len) * 2.0 * rdm_dpi_theory_ber(esn0_db - 0.2);
    if (expected_errors >= 0.01) begin
      if (modulation != int'(MOD_QPSK)) fail("fade: bit errors at this Es/N0 are judged for QPSK only");
      allow_errors = 1'b1;
      allowed_errors = expected_errors + 4.0 * $sqrt(expected_errors) + 2.0;
      frame_allowed = expected_errors / real'(frames) + 4.0 * $sqrt(expected_errors / real'(frames)) + 2.0;
      $display("fade: the judged frames may carry %.1f bit errors in all (%.2f expected 0.2 dB below %.1f dB)",
               allowed_errors, expected_errors, esn0_db);
    end
  end
  judged_as = "clean";
  if (allow_errors) judged_as = "matched";
  closed_from = "after the fade";
  if (jump != 0.0) closed_from = "from the start of the fade";
  ctl_fade_seen = rdm_dpi_sb_closed();
  ctl_fade_errors_at = rdm_dpi_sb_get("bit_errors");
  ctl_fade_watch = 1'b1;

  // one interp_limit in 2^-22 cycle per symbol, as F in 2^-32 cycle per sample
  bound = longint'(real'(interp_limit) * 1024.0 / ctl_sps);
  worst_fade = 0;
  ctl_fll_trace = 1'b1;
  apb.read(REG_LOCK, lock_was);
  $display("fade: %0d clocks from %.0f symbols, %s, LOCK 0x%08h", fade, input_symbols(),
           esn0_db < 99.0 ? $sformatf("noise kept on at Es/N0 %.1f dB", esn0_db) : "silent", lock_was);
  if (jump != 0.0) ctl_fade_closed = rdm_dpi_sb_closed();
  jumped = 1'b0;
  step = 0;
  fade_start = cycle;
  ctl_fade_begin();
  for (longint c = 64; c <= fade - 16; c += 64) begin
    ctl_fade_until(fade_start, c);
    ctl_fade_track_freq(held, worst_fade);
    apb.read(REG_LOCK, lock);
    if (lock[5:0] != lock_was[5:0])
      $display("fade: LOCK 0x%08h at %.0f symbols, in the fade", lock, input_symbols());
    lock_was = lock;
    if (jump != 0.0) ctl_fade_drain();

    // carrier step out of frame lock, which the commit applies at once
    if (jump != 0.0 && !jumped && !lock[1]) begin
      apb.read(REG_DEROT_FREQ, derot);
      step = longint'($rtoi(jump / ctl_sps * 4294967296.0));
      apb.write(REG_DEROT_FREQ, derot + 32'(step));
      apb.write(REG_CTRL, CTRL_COMMIT);
      ctl_commit_poll(4000, ok);
      if (!ok) fail("fade: the commit of the carrier step did not complete out of lock");
      jumped = 1'b1;
      $display("fade: carrier step of %.4f of the symbol rate (DEROT_FREQ by %0d) at %.0f symbols, in the fade",
               jump, step, input_symbols());
    end
  end
  if (jump != 0.0 && !jumped) fail("fade: frame lock held through the fade, so the carrier did not step");
  target = held - step;
  ctl_fade_gains("at the end of the fade");
  apb.read(REG_TED_INTEG_LO, integ);
  ctl_fade_until(fade_start, fade);
  ctl_fade_length(fade_start, fade);
  ctl_fade_end();
  fade_end = input_symbols();
  apb.read(REG_FLL_STATE, state);
  $display("fade of %0d clocks ends at %.0f symbols: F 0x%08h before, furthest %0d away (bound %0d), FLL_STATE 0x%08h, timing integrator 0x%08h",
           fade, fade_end, 32'(held), worst_fade, bound, state, integ);
  if (worst_fade > bound)
    fail($sformatf("fade: F moved by %0d during the fade, bound %0d", worst_fade, bound));

  // lock held or regained within the bound, counted from the end of the fade
  if (jump == 0.0) ctl_fade_closed = rdm_dpi_sb_closed();
  worst_after = 0;
  timing_at = -1.0;
  carrier_at = -1.0;
  timing_was = 1'b0;
  carrier_was = 1'b0;
  while (input_symbols() < fade_end + limit) begin
    bit timing_now, carrier_now;
    apb.read(REG_LOCK, lock);
    apb.read(REG_FLL_STATE, state);
    timing_now = lock[0];
    carrier_now = lock[1] && state[1];
    if (timing_now && !timing_was) timing_at = input_symbols();
    if (!timing_now) timing_at = -1.0;
    if (carrier_now && !carrier_was) carrier_at = input_symbols();
    if (!carrier_now) carrier_at = -1.0;
    timing_was = timing_now;
    carrier_was = carrier_now;
    ctl_fade_track_freq(target, worst_after);
    ctl_fade_drain();
    repeat (32) @(posedge clk);
  end
  $display("fade: timing lock from %.0f symbols, carrier lock from %.0f symbols after the fade (bound %.0f)",
           timing_at < 0.0 ? -1.0 : timing_at - fade_end, carrier_at < 0.0 ? -1.0 : carrier_at - fade_end,
           limit);
  ctl_fade_gains($sformatf("%.0f symbols after the fade", limit));
  if (timing_at < 0.0 || carrier_at < 0.0) begin
    fail($sformatf("fade: no timing and carrier lock %.0f symbols after the fade, LOCK 0x%08h, FLL_STATE 0x%08h",
                   limit, lock, state));
    ctl_fade_watch = 1'b0;
    return;
  end

  // the frames begun from the bound past the lock on
  lock_at = timing_at > carrier_at ? timing_at : carrier_at;
  clean_from = lock_at + limit;
  while (input_symbols() < clean_from) begin
    ctl_fade_track_freq(target, worst_after);
    ctl_fade_drain();
    repeat (32) @(posedge clk);
  end
  judged = rdm_dpi_tx_frames() - 1;
  if (rdm_dpi_frame_first_symbol(judged) < longint'(clean_from)) judged++;
  else
    while (judged > 0 && rdm_dpi_frame_first_symbol(judged - 1) >= longint'(clean_from)) judged--;
  $display("fade: frames %0d on, begun %.0f symbols or more after the fade, must leave %s",
           judged, clean_from - fade_end, judged_as);

  // until the judged frames have left
  deadline = longint'(frames + 4) * ctl_frame_clocks + 5000;
  while (deadline > 0) begin
    bit all;
    ctl_fade_drain();
    all = 1'b1;
    for (longint n = judged; n < judged + frames; n++) all &= ctl_fade_good(n, allow_errors);
    if (all) break;
    ctl_fade_track_freq(target, worst_after);
    repeat (32) @(posedge clk);
    deadline -= 32;
  end
  repeat (2) @(posedge clk);
  ctl_fade_watch = 1'b0;
  first_clean = -1;
  foreach (ctl_fade_clean[n])
    if (first_clean < 0 && rdm_dpi_frame_first_symbol(n) >= longint'(fade_end)) first_clean = n;
  $display("fade: frames closed %s: %0d clean, %0d with bit errors, %0d aborted, %0d unmatched, %0d with a structure error",
           closed_from, ctl_fade_kinds[0],
           ctl_fade_kinds[1], ctl_fade_kinds[2], ctl_fade_kinds[3], ctl_fade_kinds[4]);
  $display("fade: first clean frame begun after the fade is %0d, from %.0f symbols after it", first_clean,
           first_clean < 0 ? -1.0 : real'(rdm_dpi_frame_first_symbol(first_clean)) - fade_end);
  foreach (ctl_fade_other[i]) begin
    if (ctl_fade_other[i] >= judged
        && !(allow_errors && ctl_fade_other_kind[i] == FADE_CLOSED_BIT_ERRORS))
      fail($sformatf("fade: frame %0d, begun after the bound, left %s", ctl_fade_other[i],
                     ctl_closed_name(ctl_fade_other_kind[i])));
    else if (jump != 0.0 && ctl_fade_other_kind[i] != FADE_CLOSED_ABORTED
             && !(allow_errors && ctl_fade_other_kind[i] == FADE_CLOSED_BIT_ERRORS
                  && ctl_fade_errors.exists(ctl_fade_other[i])
                  && real'(ctl_fade_errors[ctl_fade_other[i]]) <= frame_allowed))
      fail($sformatf("fade: frame %0d, closed from the start of the fade, left %s%s",
                     ctl_fade_other[i], ctl_closed_name(ctl_fade_other_kind[i]),
                     ctl_fade_errors.exists(ctl_fade_other[i]) ?
                         $sformatf(" (%0d, at most %.1f allowed)", ctl_fade_errors[ctl_fade_other[i]],
                                   frame_allowed) : ""));
  end
  judged_errors = 0;
  for (longint n = judged; n < judged + frames; n++) begin
    if (!ctl_fade_good(n, allow_errors))
      fail($sformatf("fade: frame %0d, begun after the bound, did not leave %s", n, judged_as));
    else if (!ctl_fade_clean.exists(n)) judged_errors += ctl_fade_errors[n];
  end
  if (allow_errors) begin
    $display("fade: %0d bit errors in the %0d judged frames, at most %.1f allowed", judged_errors,
             frames, allowed_errors);
    if (real'(judged_errors) > allowed_errors)
      fail($sformatf("fade: %0d bit errors in the judged frames, %.1f allowed", judged_errors,
                     allowed_errors));
  end
  if (longint'(rdm_dpi_sb_get("structure_errors")) != structure)
    fail("fade: a frame after the fade is spliced or malformed");

  // F and the FLL stage after the recovery
  apb.read(REG_FLL_STATE, state);
  ctl_fll_freq(freq);
  $display("fade: F 0x%08h at the end, %0d from 0x%08h (bound %0d), furthest %0d away during the recovery (bound %0d), FLL_STATE 0x%08h",
           32'(freq), ctl_fade_distance(freq, target), 32'(target), bound, worst_after,
           longint'(recovery_limits * real'(bound)), state);
  if (jump == 0.0 && real'(worst_after) > recovery_limits * real'(bound))
    fail($sformatf("fade: F moved by %0d after the fade, bound %0d", worst_after,
                   longint'(recovery_limits * real'(bound))));
  if (ctl_fade_distance(freq, target) > bound)
    fail($sformatf("fade: F ends %0d away from 0x%08h, bound %0d", ctl_fade_distance(freq, target),
                   32'(target), bound));
  if ($value$plusargs("cfo=%f", cfo)) begin
    longint channel;
    channel = longint'(cfo / ctl_sps * 4294967296.0);
    $display("fade: the channel's offset of %.4f of the symbol rate is F %0d, F before the fade %0d away, at the end %0d away",
             cfo, channel, ctl_fade_distance(held + step, channel), ctl_fade_distance(freq + step, channel));
    if (ctl_fade_distance(freq + step, channel) > bound)
      fail($sformatf("fade: F ends %0d away from the channel's offset, bound %0d",
                     ctl_fade_distance(freq + step, channel), bound));
  end
  if (!state[0]) fail($sformatf("fade: FLL not tracking after the recovery, FLL_STATE 0x%08h", state));
endtask

// channel draws of the acquisition sweep, from the run seed alone (splitmix64)
longint unsigned ctl_draw_state;

function automatic real ctl_draw_uniform();
  longint unsigned z;
  ctl_draw_state += 64'h9E3779B97F4A7C15;
  z = ctl_draw_state;
  z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
  z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
  z = z ^ (z >> 31);
  return real'(z >> 11) / 9007199254740992.0;
endfunction

// one of count values on a grid from low, or the value of +pin_<name>
// The draw is made even when a plusarg pins it, so that the other draws of the seed stay.
function automatic real ctl_draw_grid(string name, real low, real step, int count);
  real value;
  int k;
  k = int'($floor(ctl_draw_uniform() * real'(count)));
  if (k >= count) k = count - 1;
  value = low + step * real'(k);
  void'($value$plusargs({"pin_", name, "=%f"}, value));
  return value;
endfunction

function automatic real ctl_draw_sign(string name, real magnitude);
  real value;
  value = ctl_draw_uniform() < 0.5 ? magnitude : -magnitude;
  void'($value$plusargs({"pin_", name, "=%f"}, value));
  return value;
endfunction

// frames closed at the port in the drawn runs, taken at every clock with the bit errors of each
bit ctl_drawn_watch;
longint ctl_drawn_seen;
longint ctl_drawn_errors_at;
int ctl_drawn_kind[$];
longint ctl_drawn_number[$];
longint ctl_drawn_errors[$];
real ctl_drawn_at[$];

always @(negedge clk) begin
  if (ctl_drawn_watch) begin
    longint total;
    total = rdm_dpi_sb_get("bit_errors");
    while (ctl_drawn_seen < rdm_dpi_sb_closed()) begin
      ctl_drawn_kind.push_back(rdm_dpi_sb_closed_kind(ctl_drawn_seen));
      ctl_drawn_number.push_back(rdm_dpi_sb_closed_number(ctl_drawn_seen));
      ctl_drawn_errors.push_back(total - ctl_drawn_errors_at);
      ctl_drawn_at.push_back(ctl_acquire_symbols());
      ctl_drawn_seen++;
    end
    ctl_drawn_errors_at = total;
  end
end

localparam int DRAWN_CLOSED_UNMATCHED = 3;
localparam int DRAWN_CLOSED_STRUCTURE = 4;

// closed index of transmitted frame n, left matched or aborted, or -1
function automatic int ctl_drawn_find(longint n);
  foreach (ctl_drawn_number[i])
    if (ctl_drawn_number[i] == n && ctl_drawn_kind[i] <= FADE_CLOSED_ABORTED) return i;
  return -1;
endfunction

// lock from reset on a channel of the acquisition target drawn from the seed, then the frames
// begun after lock
task automatic ctl_test_acquire_drawn();
  real sps, baud, limit, ppm, cfo, phase, delay, lock_at, expected_errors, allowed_errors;
  int frames, last_before;
  longint judged, deadline, judged_errors;
  bit held, lost_lock;
  logic [31:0] lock, fll;
  limit = 20000.0;
  frames = 2;
  void'($value$plusargs("clean_frames=%d", frames));

  // the channel of the seed
  ctl_draw_state = 64'(seed);
  sps = ctl_draw_grid("sps", 2.40, 0.01, 81);
  rolloff = ctl_draw_grid("rolloff", 0.20, 0.01, 16);
  ppm = ctl_draw_sign("ppm", 200.0);
  cfo = ctl_draw_sign("cfo", 0.01);
  phase = ctl_draw_grid("phase", 0.0, 2.0 * 3.14159265358979 / 1024.0, 1024);
  delay = ctl_draw_grid("delay", 0.0, sps / 256.0, 256);
  rdm_dpi_chan_set("rolloff", rolloff);
  rdm_dpi_chan_set("ppm", ppm);
  rdm_dpi_chan_set("cfo", cfo);
  rdm_dpi_chan_set("phase", phase);
  ctl_delay = delay;
  baud = CTL_CLOCK_HZ * real'(LANES) / sps;
  $display("%s: drawn channel of seed %0d: %.2f samples per symbol (%.3f Mbaud), roll-off %.2f, %s%0d ppm, carrier offset %s%.2f%% of the symbol rate, phase %.4f rad, delay %.4f samples",
           run_name, seed, sps, baud / 1e6, rolloff, ppm < 0.0 ? "-" : "+", int'(ppm < 0.0 ? -ppm : ppm),
           cfo < 0.0 ? "-" : "+", 100.0 * (cfo < 0.0 ? -cfo : cfo), phase, delay);
  ctl_fll_trace = 1'b1;
  ctl_start(baud, 0, esn0_db, ctl_bnt);
  ctl_check_target(sps, ppm, cfo);
  ctl_drawn_seen = rdm_dpi_sb_closed();
  ctl_drawn_errors_at = rdm_dpi_sb_get("bit_errors");
  ctl_drawn_watch = 1'b1;

  // lock search, ended once both locks are held to keep the run short
  ctl_poll_lock(2.0 * limit, 1'b1, held);
  check_lock_points("drawn acquisition", limit);
  ctl_sweep_line(sps, ppm, cfo, limit);
  if (!held) begin
    ctl_drawn_watch = 1'b0;
    return;
  end

  // the frames begun after lock, with the lock point as a channel symbol index
  lock_at = timing_lock_at > carrier_lock_at ? timing_lock_at : carrier_lock_at;
  lock_at += rdm_dpi_symbols_at(0.0);
  judged = rdm_dpi_tx_frames() - 1;
  if (rdm_dpi_frame_first_symbol(judged) < longint'(lock_at)) judged++;
  else
    while (judged > 0 && rdm_dpi_frame_first_symbol(judged - 1) >= longint'(lock_at)) judged--;
  $display("%s: frames %0d to %0d, begun after lock, must leave matched", run_name, judged,
           judged + longint'(frames) - 1);
  lost_lock = 1'b0;
  deadline = cycle + longint'(frames + 4) * ctl_frame_clocks + 5000;
  while (cycle < deadline) begin
    bit all;
    all = 1'b1;
    for (longint n = judged; n < judged + longint'(frames); n++) all &= ctl_drawn_find(n) >= 0;
    if (all) break;
    apb.read(REG_LOCK, lock);
    apb.read(REG_FLL_STATE, fll);
    if (!lost_lock && !(lock[0] && lock[1] && fll[1])) begin
      lost_lock = 1'b1;
      fail($sformatf("drawn acquisition: lock lost at %.0f symbols, LOCK 0x%08h, FLL_STATE 0x%08h",
                     ctl_acquire_symbols(), lock, fll));
    end
  end
  repeat (2) @(posedge clk);
  ctl_drawn_watch = 1'b0;

  // verdict on every frame closed from the last one begun before lock
  last_before = -1;
  foreach (ctl_drawn_number[i])
    if (ctl_drawn_number[i] >= 0 && ctl_drawn_number[i] < judged) last_before = i;
  judged_errors = 0;
  foreach (ctl_drawn_kind[i]) begin
    $display("%s: frame %0d (begun at symbol %0d) left %s at %.0f symbols", run_name,
             ctl_drawn_number[i], ctl_drawn_number[i] < 0 ? -1 : rdm_dpi_frame_first_symbol(ctl_drawn_number[i]),
             ctl_closed_name(ctl_drawn_kind[i]), ctl_drawn_at[i]);
    if (ctl_drawn_kind[i] == DRAWN_CLOSED_STRUCTURE)
      fail($sformatf("drawn acquisition: closed frame %0d left with a structure error", i));
    else if (i > last_before && ctl_drawn_kind[i] == DRAWN_CLOSED_UNMATCHED)
      fail($sformatf("drawn acquisition: a frame closed after lock left unmatched (nearest frame %0d)",
                     ctl_drawn_number[i]));
    else if (ctl_drawn_number[i] >= judged && ctl_drawn_number[i] < judged + longint'(frames))
      judged_errors += ctl_drawn_errors[i];
  end
  for (longint n = judged; n < judged + longint'(frames); n++) begin
    int i;
    i = ctl_drawn_find(n);
    if (i < 0) fail($sformatf("drawn acquisition: frame %0d, begun after lock, did not leave", n));
    else if (ctl_drawn_kind[i] == FADE_CLOSED_ABORTED)
      fail($sformatf("drawn acquisition: frame %0d, begun after lock, left aborted", n));
    else $display("%s: frame %0d left %s", run_name, n, ctl_closed_name(ctl_drawn_kind[i]));
  end
  expected_errors = real'(frames) * real'(data_len) * 2.0 * rdm_dpi_theory_ber(esn0_db - 0.2);
  allowed_errors = expected_errors + 4.0 * $sqrt(expected_errors) + 2.0;
  $display("%s: %0d bit errors in the %0d frames after lock, at most %.1f allowed (%.1f expected 0.2 dB below %.1f dB)",
           run_name, judged_errors, frames, allowed_errors, expected_errors, esn0_db);
  if (real'(judged_errors) > allowed_errors)
    fail($sformatf("drawn acquisition: %0d bit errors in the frames after lock, %.1f allowed",
                   judged_errors, allowed_errors));
  if (rdm_dpi_sb_get("structure_errors") != 0) fail("drawn acquisition: a frame left malformed");
endtask

task automatic ctl_test_acquire_case();
  string which;
  which = "lock";
  void'($value$plusargs("case=%s", which));
  case (which)
    "lock": ctl_test_acquire();
    "drawn": ctl_test_acquire_drawn();
    "fade_silent": ctl_test_fade_silent();
    "fade_bound": ctl_test_fade_bound();
    default: fail($sformatf("unknown acquisition case %s", which));
  endcase
endtask
