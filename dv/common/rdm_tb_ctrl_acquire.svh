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

// lock from reset on one channel of the acquisition target, counted from the first input sample
task automatic ctl_test_acquire();
  real baud, limit;
  logic [31:0] gain, interp_limit, state;
  baud  = LANES == TM_LANES ? 600.0 : 2400.0;
  limit = 20000.0;
  void'($value$plusargs("baud=%f", baud));
  ctl_fll_trace = 1'b1;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  apb.read(REG_FLL_GAIN, gain);
  apb.read(REG_FLL_LIMIT, interp_limit);
  $display("%s: roll-off %.2f, FLL_GAIN pull_shift %0d track_shift %0d, FLL_LIMIT %0d", run_name,
           rolloff, gain[4:0], gain[12:8], interp_limit);
  watch_lock(2.0 * limit);
  check_lock_points("acquisition", limit);

  // the lock holds, with the frames after it delivered
  rdm_dpi_sb_restart();
  ctl_wait_frames(4);
  check_delivered("after lock", 3);
  apb.read(REG_FLL_STATE, state);
  if (!state[1]) fail($sformatf("FLL left the tracking stage after lock, FLL_STATE 0x%08h", state));
endtask

// The signal fades to zero samples with valid high while the loop tracks, and comes back.
// F must stay within one interp_limit of its value before the fade, and clean frames must
// follow within the acquisition bound.
task automatic ctl_test_fade_silent();
  real baud, limit;
  int fade;
  longint held, freq, worst, bound;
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
  rdm_dpi_fade(0.0);
  for (int c = 0; c < fade; c += 64) begin
    repeat (64) @(posedge clk);
    ctl_fll_freq(freq);
    if (freq - held > worst) worst = freq - held;
    if (held - freq > worst) worst = held - freq;
  end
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

// scoreboard kind of a clean frame
localparam int FADE_CLOSED_CLEAN = 0;

// frames closed at the port from the end of a fade, read at every poll because the scoreboard
// keeps only the last 64
longint ctl_fade_closed;
longint ctl_fade_kinds[5];
bit ctl_fade_clean[longint];
longint ctl_fade_other[$];
int ctl_fade_other_kind[$];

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

// The signal fades with valid high while the FLL tracks, with the channel noise kept on below
// Es/N0 99 dB, and comes back. F must stay within one interp_limit of its value before the fade,
// during the fade and through the recovery. Timing and frame lock must be held or regained, with
// pilot interpolation on, within the acquisition bound from the end of the fade, and every frame
// that the channel begins from the bound past that lock on must leave clean.
task automatic ctl_test_fade_bound();
  real baud, limit, fade_end, timing_at, carrier_at, lock_at, clean_from;
  int fade, frames;
  longint held, worst_fade, worst_after, bound, first_clean, judged, deadline, structure;
  bit timing_was, carrier_was;
  logic [31:0] state, lock, lock_was, interp_limit, integ;
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  fade = 40000;
  limit = 20000.0;
  frames = 4;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("fade_cycles=%d", fade));
  void'($value$plusargs("clean_frames=%d", frames));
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

  // one interp_limit in 2^-22 cycle per symbol, as F in 2^-32 cycle per sample
  bound = longint'(real'(interp_limit) * 1024.0 / ctl_sps);
  worst_fade = 0;
  ctl_fll_trace = 1'b1;
  apb.read(REG_LOCK, lock_was);
  $display("fade: %0d clocks from %.0f symbols, %s, LOCK 0x%08h", fade, input_symbols(),
           esn0_db < 99.0 ? $sformatf("noise kept on at Es/N0 %.1f dB", esn0_db) : "silent", lock_was);
  rdm_dpi_fade(0.0);
  for (int c = 0; c < fade; c += 64) begin
    repeat (64) @(posedge clk);
    ctl_fade_track_freq(held, worst_fade);
    apb.read(REG_LOCK, lock);
    if (lock[5:0] != lock_was[5:0])
      $display("fade: LOCK 0x%08h at %.0f symbols, in the fade", lock, input_symbols());
    lock_was = lock;
  end
  ctl_fade_gains("at the end of the fade");
  apb.read(REG_TED_INTEG_LO, integ);
  rdm_dpi_fade(1.0);
  fade_end = input_symbols();
  apb.read(REG_FLL_STATE, state);
  $display("fade of %0d clocks ends at %.0f symbols: F 0x%08h before, furthest %0d away (bound %0d), FLL_STATE 0x%08h, timing integrator 0x%08h",
           fade, fade_end, 32'(held), worst_fade, bound, state, integ);
  if (worst_fade > bound)
    fail($sformatf("fade: F moved by %0d during the fade, bound %0d", worst_fade, bound));

  // lock held or regained within the bound, counted from the end of the fade
  ctl_fade_closed = rdm_dpi_sb_closed();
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
    ctl_fade_track_freq(held, worst_after);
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
    return;
  end

  // the frames begun from the bound past the lock on
  lock_at = timing_at > carrier_at ? timing_at : carrier_at;
  clean_from = lock_at + limit;
  while (input_symbols() < clean_from) begin
    ctl_fade_track_freq(held, worst_after);
    ctl_fade_drain();
    repeat (32) @(posedge clk);
  end
  judged = rdm_dpi_tx_frames() - 1;
  if (rdm_dpi_frame_first_symbol(judged) < longint'(clean_from)) judged++;
  else
    while (judged > 0 && rdm_dpi_frame_first_symbol(judged - 1) >= longint'(clean_from)) judged--;
  $display("fade: frames %0d on, begun %.0f symbols or more after the fade, must leave clean",
           judged, clean_from - fade_end);

  // until the judged frames have left
  deadline = longint'(frames + 4) * ctl_frame_clocks + 5000;
  while (deadline > 0) begin
    bit all;
    ctl_fade_drain();
    all = 1'b1;
    for (longint n = judged; n < judged + frames; n++) all &= ctl_fade_clean.exists(n);
    if (all) break;
    ctl_fade_track_freq(held, worst_after);
    repeat (32) @(posedge clk);
    deadline -= 32;
  end
  first_clean = -1;
  foreach (ctl_fade_clean[n])
    if (first_clean < 0 && rdm_dpi_frame_first_symbol(n) >= longint'(fade_end)) first_clean = n;
  $display("fade: frames closed after the fade: %0d clean, %0d with bit errors, %0d aborted, %0d unmatched, %0d with a structure error",
           ctl_fade_kinds[0], ctl_fade_kinds[1], ctl_fade_kinds[2], ctl_fade_kinds[3], ctl_fade_kinds[4]);
  $display("fade: first clean frame begun after the fade is %0d, from %.0f symbols after it", first_clean,
           first_clean < 0 ? -1.0 : real'(rdm_dpi_frame_first_symbol(first_clean)) - fade_end);
  foreach (ctl_fade_other[i])
    if (ctl_fade_other[i] >= judged)
      fail($sformatf("fade: frame %0d, begun after the bound, left %s", ctl_fade_other[i],
                     ctl_closed_name(ctl_fade_other_kind[i])));
  for (longint n = judged; n < judged + frames; n++)
    if (!ctl_fade_clean.exists(n)) fail($sformatf("fade: frame %0d, begun after the bound, did not leave clean", n));
  if (longint'(rdm_dpi_sb_get("structure_errors")) != structure)
    fail("fade: a frame after the fade is spliced or malformed");

  // F and the FLL stage after the recovery
  apb.read(REG_FLL_STATE, state);
  $display("fade: F furthest %0d away during the recovery (bound %0d), FLL_STATE 0x%08h at the end",
           worst_after, bound, state);
  if (worst_after > bound)
    fail($sformatf("fade: F moved by %0d after the fade, bound %0d", worst_after, bound));
  if (!state[0]) fail($sformatf("fade: FLL not tracking after the recovery, FLL_STATE 0x%08h", state));
endtask

task automatic ctl_test_acquire_case();
  string which;
  which = "lock";
  void'($value$plusargs("case=%s", which));
  case (which)
    "lock": ctl_test_acquire();
    "fade_silent": ctl_test_fade_silent();
    "fade_bound": ctl_test_fade_bound();
    default: fail($sformatf("unknown acquisition case %s", which));
  endcase
endtask
