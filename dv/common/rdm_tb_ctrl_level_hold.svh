// frames after a fade longer than the gain hold and after a step of the input level

localparam int HOLD_CNT_TED_LOCK_LOSS = 12;
localparam int HOLD_CNT_EQ_ACC_SAT = 41;

// closed frames, each with its bit errors and the input position when it closed
bit hold_watch;
longint hold_seen;
longint hold_errors_at;
real hold_last_close;
int hold_kind[$];
longint hold_number[$];
longint hold_errors[$];
real hold_closed_at[$];

// A frame closes on its last beat and one beat leaves per clock, so the growth of the error
// total between two falling edges belongs to the one frame closed in that clock.
always @(negedge clk) begin
  if (hold_watch) begin
    longint total;
    total = rdm_dpi_sb_get("bit_errors");
    while (hold_seen < rdm_dpi_sb_closed()) begin
      int kind;
      kind = rdm_dpi_sb_closed_kind(hold_seen);
      if (kind < 0) fail("level hold: a closed frame fell out of the scoreboard's history");
      hold_kind.push_back(kind);
      hold_number.push_back(rdm_dpi_sb_closed_number(hold_seen));
      hold_errors.push_back(kind == CLOSED_BIT_ERRORS ? total - hold_errors_at : 0);
      hold_closed_at.push_back(input_symbols());
      hold_last_close = input_symbols();
      hold_seen++;
    end
    hold_errors_at = total;
  end
end

// Lock is read over APB as software reads it, every 32 clocks, and is held while LOCK has
// both TIMING_LOCK and FRAME_LOCK set and neither lock-loss counter has moved since the last
// poll. A loss is placed at the last poll that read lock held and a regain at the first poll
// that reads it held again, so each window that the rule exempts is wider than the block's
// own by up to one poll at each end. From the event on, lock held with no frame out for
// 20 / B_L*T symbols after the event, the last regain or the last frame out, whichever is
// latest, is a failure.
bit hold_locked;
real hold_held_at;
longint hold_losses;
real hold_lost[$];
real hold_regained[$];
real hold_quiet_from;
bit hold_quiet_seen;

task automatic hold_poll();
  logic [31:0] lock, ted_loss, sync_loss;
  longint losses;
  real now;
  bit both;
  read_counter(HOLD_CNT_TED_LOCK_LOSS, ted_loss);
  read_counter(CNT_SYNC_LOCK_LOSS, sync_loss);
  apb.read(REG_LOCK, lock);
  now = input_symbols();
  both = lock[0] && lock[1];
  losses = longint'(ted_loss) + longint'(sync_loss);
  if (hold_locked && (!both || losses != hold_losses)) begin
    hold_lost.push_back(hold_held_at);
    hold_locked = 1'b0;
    $display("level hold: lock lost by %.0f symbols, LOCK 0x%08h", now, lock);
  end
  if (!hold_locked && both) begin
    hold_regained.push_back(now);
    hold_locked = 1'b1;
    $display("level hold: timing and frame lock at %.0f symbols", now);
  end
  if (both) hold_held_at = now;
  hold_losses = losses;

  // lock held with no frame out
  if (hold_quiet_from >= 0.0) begin
    real since;
    since = hold_quiet_from;
    if (hold_regained.size() != 0 && hold_regained[$] > since) since = hold_regained[$];
    if (hold_last_close > since) since = hold_last_close;
    if (hold_locked && now - since > 20.0 / ctl_bnt) begin
      if (!hold_quiet_seen)
        fail($sformatf("level hold: lock held at %.0f symbols with no frame out for %.0f symbols",
                       now, now - since));
      hold_quiet_seen = 1'b1;
    end else begin
      hold_quiet_seen = 1'b0;
    end
  end
endtask

task automatic hold_run(real stop_at);
  while (input_symbols() < stop_at) begin
    hold_poll();
    repeat (32) @(posedge clk);
  end
endtask

// A frame that starts before the first lock, out of lock, or less than 20 / B_L*T symbols
// after lock is regained may carry bit errors without the abort flag (interface
// specification, AXI4-Stream masters).
function automatic bit hold_exempt(real start);
  real rule_window;
  rule_window = 20.0 / ctl_bnt;
  if (hold_regained.size() == 0 || start < hold_regained[0]) return 1'b1;
  foreach (hold_lost[i]) begin
    if (i + 1 >= hold_regained.size()) begin
      if (start >= hold_lost[i]) return 1'b1;
    end else if (start >= hold_lost[i] && start < hold_regained[i+1] + rule_window) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic real hold_start(longint number);
  return real'(rdm_dpi_frame_first_symbol(number));
endfunction

// an unmatched frame has no number of its own, so it is named by its close
function automatic string hold_frame_text(int i, real event_at);
  if (hold_kind[i] == CLOSED_UNMATCHED || hold_number[i] < 0)
    return $sformatf("a frame closed %.0f symbols after the event left %s",
                     hold_closed_at[i] - event_at, ctl_closed_name(hold_kind[i]));
  return $sformatf("frame %0d from %.0f symbols after the event left %s (%0d bit errors)",
                   hold_number[i], hold_start(hold_number[i]) - event_at,
                   ctl_closed_name(hold_kind[i]), hold_errors[i]);
endfunction

task automatic hold_status(string what, bit taps_too = 1'b1);
  logic [31:0] front, mfilt, eq, sig, err, restarts, uw_restarts, acc_sat;
  real mer;
  apb.read(ADDR_FRONT_AGC_EST, front);
  apb.read(ADDR_MFILT_GAIN_EST, mfilt);
  apb.read(REG_EQ_STATE, eq);
  apb.read(REG_MER_SIG, sig);
  apb.read(REG_MER_ERR, err);
  read_counter(CNT_EQ_RESTART, restarts);
  read_counter(CNT_EQ_UW_RESTART, uw_restarts);
  read_counter(HOLD_CNT_EQ_ACC_SAT, acc_sat);
  mer = err == 0 ? 99.0 : 10.0 * $log10(real'(sig) / real'(err));
  $display("level hold %s: FRONT_AGC_EST %0d, MFILT_GAIN_EST %0d, EQ_STATE %0d, MER %.1f dB (MER_SIG %0d, MER_ERR %0d), CNT_EQ_RESTART %0d, CNT_EQ_UW_RESTART %0d, CNT_EQ_ACC_SAT %0d",
           what, front[15:0], mfilt[15:0], eq[2:0], mer, sig, err, restarts, uw_restarts, acc_sat);
  if (LANES == GW_LANES && taps_too) begin
    logic [31:0] taps[EQ_TAPS];
    string text;
    read_taps(taps);
    text = "";
    foreach (taps[k]) begin
      logic signed [15:0] re, im;
      re = taps[k][31:16];
      im = taps[k][15:0];
      text = {text, $sformatf(" (%0d, %0d)", re, im)};
    end
    $display("level hold %s: EQ_TAP%s", what, text);
  end
endtask

// bounds of a range plusarg low:high
function automatic void hold_range(string name, string text, inout real low, inout real high);
  real parsed_low, parsed_high;
  if (text == "") return;
  if ($sscanf(text, "%f:%f", parsed_low, parsed_high) != 2 || parsed_high < parsed_low) begin
    fail($sformatf("run setup: %s=%s not understood", name, text));
    return;
  end
  low  = parsed_low;
  high = parsed_high;
endfunction

// Format and channel of a random run, each draw pinned by its own plusarg. With +max_stages
// the fade draws one to that many halfband stages and 2.8 to 3.8 samples per symbol after
// them, within +sps_range at the converter, and the fade length from +fade_range.
function automatic void hold_draw(string which, int max_stages, inout real sps, inout int fade,
                                  inout int stages);
  ctl_seed(seed, 0);
  modulation = ctl_draw(int'(MOD_QPSK), int'(MOD_8PSK));
  if (which == "fade") begin
    string text;
    real uw_low, uw_high, data_low, data_high, fade_low, fade_high, sps_low, sps_high;
    real after_low, after_high;
    if (max_stages > 0) begin
      uw_low = 28.0;
      uw_high = 62.0;
      data_low = 146.0;
      data_high = 299.0;
      fade_low = 35000.0;
      fade_high = 45000.0;
    end else begin
      uw_low = 24.0;
      uw_high = 64.0;
      data_low = 100.0;
      data_high = 300.0;
      fade_low = 32000.0;
      fade_high = 42000.0;
    end
    text = "";
    void'($value$plusargs("data_range=%s", text));
    hold_range("data_range", text, data_low, data_high);
    text = "";
    void'($value$plusargs("fade_range=%s", text));
    hold_range("fade_range", text, fade_low, fade_high);

    uw_len = ctl_draw(int'(uw_low), int'(uw_high));
    uw = {16'(ctl_draw(0, 65535)), 16'(ctl_draw(0, 65535)), 16'(ctl_draw(0, 65535)),
          16'(ctl_draw(0, 65535))};
    if (uw_len < 64) uw &= (64'h1 << uw_len) - 1;
    data_len = ctl_draw(int'(data_low), int'(data_high));
    pilot_en = ctl_draw(0, 1);
    pilot_code = ctl_draw(0, 7);
    if (max_stages > 0) begin
      sps_low = 0.0;
      sps_high = 1e9;
      text = "";
      void'($value$plusargs("sps_range=%s", text));
      hold_range("sps_range", text, sps_low, sps_high);
      stages = ctl_draw(1, max_stages);
      after_low = sps_low / real'(1 << stages) > 2.8 ? sps_low / real'(1 << stages) : 2.8;
      after_high = sps_high / real'(1 << stages) < 3.8 ? sps_high / real'(1 << stages) : 3.8;
      if (after_high < after_low)
        fail($sformatf("run setup: no rate of 2.8 to 3.8 samples per symbol behind %0d stages within %.2f to %.2f at the converter",
                       stages, sps_low, sps_high));
      sps = real'(ctl_draw(int'($ceil(after_low * 1000.0)), int'($floor(after_high * 1000.0))))
          / 1000.0 * real'(1 << stages);
    end else begin
      sps = real'(ctl_draw(2600, 3400)) / 1000.0;
    end
    fade = ctl_draw(int'(fade_low), int'(fade_high));
  end else begin
    sps = real'(ctl_draw(2400, 4400)) / 1000.0;
    rolloff = real'(ctl_draw(20, 30)) / 100.0;
  end
  void'($value$plusargs("modulation=%d", modulation));
  void'($value$plusargs("uw_len=%d", uw_len));
  void'($value$plusargs("uw=%h", uw));
  void'($value$plusargs("data_len=%d", data_len));
  void'($value$plusargs("pilot_en=%d", pilot_en));
  void'($value$plusargs("pilot_code=%d", pilot_code));
  void'($value$plusargs("rolloff=%f", rolloff));
endfunction

// Acquisition, clean frames, then either a fade of +fade_cycles clocks with valid high and
// the same signal back (+case=fade), or a step of signal and noise by +step_db (+case=step),
// with +hold_symbols a step back to the run's level that many symbols later. +sps is in
// converter samples and +stages sets the halfband stages. Every frame that starts after the
// fade, or closes after the first step, and leaves without the abort flag must be clean unless
// the lock rule above exempts it, and none may be malformed. After a fade lock must be
// regained within +lock_limit symbols, and every frame that starts from 20 / B_L*T symbols
// after the last regain to the end of the run must leave clean. After a step the last
// +tail_frames frames of the run must leave clean, and the run is stretched until they start
// 20 / B_L*T symbols after the last regain. The run goes on for +after_symbols from the fade's
// end or the last step.
task automatic ctl_test_level_hold();
  string which;
  real sps, baud, rule_window, lock_limit, event_at, last_event_at, run_symbols, stop_at;
  real clean_from, cap, step_db, hold_symbols;
  int fade, before_frames, tail_frames, stages, max_stages;
  longint first, last, judged, missing, wrong, structure;
  int from_index;
  longint fade_start;
  real delay;
  bit all;
  which = "fade";
  void'($value$plusargs("case=%s", which));
  if (which != "fade" && which != "step") begin
    fail($sformatf("unknown level hold case %s", which));
    return;
  end
  sps = 3.0;
  stages = 0;
  max_stages = 0;
  hold_symbols = 0.0;
  hold_quiet_from = -1.0;
  hold_quiet_seen = 1'b0;
  fade = 36000;
  step_db = -30.0;
  before_frames = 3;
  tail_frames = 4;
  lock_limit = 20000.0;
  run_symbols = which == "fade" ? 80000.0 : 60000.0;
  void'($value$plusargs("max_stages=%d", max_stages));
  if ($test$plusargs("random")) hold_draw(which, max_stages, sps, fade, stages);
  void'($value$plusargs("sps=%f", sps));
  void'($value$plusargs("stages=%d", stages));
  void'($value$plusargs("hold_symbols=%f", hold_symbols));
  void'($value$plusargs("fade_cycles=%d", fade));
  void'($value$plusargs("step_db=%f", step_db));
  void'($value$plusargs("before_frames=%d", before_frames));
  void'($value$plusargs("tail_frames=%d", tail_frames));
  void'($value$plusargs("lock_limit=%f", lock_limit));
  void'($value$plusargs("after_symbols=%f", run_symbols));
  ctl_bnt = program_bnt(modulation, rolloff);
  rule_window = 20.0 / ctl_bnt;
  baud = CTL_CLOCK_HZ * real'(LANES) / sps;
  rdm_dpi_chan_set("rolloff", rolloff);
  $display("level hold %s: uw %0d (0x%0h), data %0d, pilots %0d code %0d, modulation %0d, roll-off %.2f, %.3f samples per symbol, %0d halfband stages, B_L*T %.1e, lock rule window %.0f symbols",
           which, uw_len, uw, data_len, pilot_en, pilot_code, modulation, rolloff, sps, stages,
           ctl_bnt, rule_window);
  obuf_check_on = 1'b0;
  ctl_start(baud, stages, esn0_db, ctl_bnt);

  // lock and clean frames
  ctl_level_watch(0.0, longint'(200000.0 * ctl_sps_in / real'(LANES)), 1'b1);
  if (ctl_level_timing_at < 0.0 || ctl_level_carrier_at < 0.0) begin
    fail("level hold: no timing and carrier lock from reset");
    return;
  end
  rdm_dpi_sb_restart();
  hold_seen = rdm_dpi_sb_closed();
  hold_errors_at = rdm_dpi_sb_get("bit_errors");
  hold_watch = 1'b1;
  ctl_frames_after_gap(before_frames, rule_window);
  check_clean("level hold: before the event", before_frames);
  hold_status("before the event");
  hold_locked = 1'b0;
  hold_lost.delete();
  hold_regained.delete();
  hold_poll();
  if (!hold_locked) fail("level hold: lock not held before the event");
  from_index = hold_kind.size();

  // the event
  if (which == "fade") begin
    $display("level hold: silent fade of %0d clocks from %.0f symbols", fade, input_symbols());
    fade_start = cycle;
    rdm_dpi_fade(0.0);
    while (cycle - fade_start + 256 < longint'(fade)) begin
      hold_poll();
      repeat (32) @(posedge clk);
    end
    hold_status("at the end of the fade", 1'b0);
    while (cycle - fade_start < longint'(fade)) @(posedge clk);
    rdm_dpi_fade(1.0);
    event_at = input_symbols();
    hold_quiet_from = event_at;
  end else begin
    longint at, back_at;
    at = longint'($ceil(ctl_frame_sample(real'(rdm_dpi_samples() + 64 * LANES), uw_len + 48)));
    back_at = hold_symbols > 0.0 ? longint'($ceil(ctl_frame_sample(
        real'(at) + hold_symbols * rdm_ctrl_symbol_period(), uw_len + 48))) : -1;
    if (rdm_dpi_level_step(at, step_db) != 0
        || (back_at >= 0 && rdm_dpi_level_step(back_at, 0.0) != 0)) begin
      fail($sformatf("level hold: step at sample %0d or %0d refused by the channel", at, back_at));
      return;
    end
    while (rdm_dpi_samples() < at) begin
      hold_poll();
      repeat (32) @(posedge clk);
    end
    $display("level hold: signal and noise stepped by %.1f dB at %.0f symbols", step_db,
             input_symbols());
    hold_quiet_from = input_symbols();
    event_at = input_symbols();
    while (back_at >= 0 && rdm_dpi_samples() < back_at) begin
      hold_poll();
      repeat (32) @(posedge clk);
    end
    if (back_at >= 0)
      $display("level hold: signal and noise back at the run's level at %.0f symbols, %.0f after the first step",
               input_symbols(), input_symbols() - event_at);
  end
  last_event_at = input_symbols();

  // run on, stretched until the judged frames have started after the last regain
  cap = last_event_at + run_symbols + 200000.0;
  hold_run(last_event_at + run_symbols);
  forever begin
    real regain;
    regain = hold_regained[$];
    clean_from = regain + rule_window;
    if (which == "fade" && clean_from < event_at) clean_from = event_at;
    stop_at = clean_from + real'(tail_frames + 1) * real'(rdm_dpi_frame_length());
    if (input_symbols() >= cap || (hold_locked && input_symbols() >= stop_at)) break;
    hold_run(input_symbols() + real'(rdm_dpi_frame_length()));
  end
  hold_status("at the end of the run");
  $display("level hold: %0d losses of lock after the event, last lock from %.0f symbols (%.0f after the event)",
           hold_lost.size(), hold_regained[$], hold_regained[$] - event_at);
  if (!hold_locked) fail($sformatf("level hold: not locked %.0f symbols after the event",
                                   input_symbols() - event_at));
  else if (which == "fade" && hold_regained[$] > event_at + lock_limit)
    fail($sformatf("level hold: lock regained %.0f symbols after the event, bound %.0f",
                   hold_regained[$] - event_at, lock_limit));

  // the judged frames, and time for them to leave
  last = rdm_dpi_tx_frames() - 1;
  while (last >= 0 && hold_start(last + 1) > input_symbols()) last--;
  if (which == "step") clean_from = hold_start(last - tail_frames + 1) > clean_from ?
      hold_start(last - tail_frames + 1) : clean_from;
  first = last + 1;
  while (first > 0 && hold_start(first - 1) >= clean_from) first--;
  $display("level hold: frames %0d to %0d, from %.0f symbols after the event, must leave clean",
           first, last, hold_start(first) - event_at);
  if (last - first + 1 < tail_frames)
    fail($sformatf("level hold: %0d judged frames, at least %0d needed", last - first + 1,
                   tail_frames));
  for (int k = 0; k < 8 * int'(ctl_frame_clocks) + 5000; k += 32) begin
    all = 1'b1;
    foreach (hold_number[i]) if (hold_number[i] == last) all = 1'b0;
    if (!all) break;
    repeat (32) @(posedge clk);
  end
  repeat (2) @(posedge clk);
  hold_watch = 1'b0;

  // An unmatched frame's number is only its nearest transmitted frame, so it is taken to start
  // at its close less the longest delay from start to close of a clean frame, the earliest
  // start that the exemption can be given.
  delay = 0.0;
  foreach (hold_kind[i])
    if (hold_kind[i] == CLOSED_CLEAN && hold_closed_at[i] - hold_start(hold_number[i]) > delay)
      delay = hold_closed_at[i] - hold_start(hold_number[i]);
  $display("level hold: longest delay from the start of a clean frame to its close %.0f symbols", delay);

  // the lock rule on every frame closed from the event on
  wrong = 0;
  structure = 0;
  for (int i = from_index; i < hold_kind.size(); i++) begin
    real start;
    start = hold_kind[i] == CLOSED_UNMATCHED || hold_number[i] < 0 ? hold_closed_at[i] - delay :
        hold_start(hold_number[i]);
    // frames begun in the fade are left to the fade tests
    if (which == "fade" && start < event_at) continue;
    if (hold_kind[i] == CLOSED_STRUCTURE) begin
      structure++;
      fail($sformatf("level hold: a frame closed at %.0f symbols is malformed", hold_closed_at[i]));
    end else if (hold_kind[i] == CLOSED_BIT_ERRORS || hold_kind[i] == CLOSED_UNMATCHED) begin
      if (!hold_exempt(start)) begin
        wrong++;
        if (wrong <= 12)
          $display("level hold: %s without the abort flag, in lock", hold_frame_text(i, event_at));
      end else if ($test$plusargs("frame_log")) begin
        $display("level hold: %s, exempt", hold_frame_text(i, event_at));
      end
    end
  end

  // every judged frame present and clean
  missing = 0;
  for (judged = first; judged <= last; judged++) begin
    bit clean;
    clean = 1'b0;
    foreach (hold_number[i]) if (hold_number[i] == judged && hold_kind[i] == CLOSED_CLEAN) clean = 1'b1;
    if (!clean) missing++;
  end
  begin
    longint kinds[5];
    for (int i = from_index; i < hold_kind.size(); i++) kinds[hold_kind[i]]++;
    $display("level hold: frames closed from the event on: %0d clean, %0d with bit errors, %0d aborted, %0d unmatched, %0d malformed",
             kinds[CLOSED_CLEAN], kinds[CLOSED_BIT_ERRORS], kinds[CLOSED_ABORTED],
             kinds[CLOSED_UNMATCHED], kinds[CLOSED_STRUCTURE]);
  end
  $display("level hold: %0d of the %0d judged frames did not leave clean, %0d frames wrong without the abort flag in lock",
           missing, last - first + 1, wrong);
  if (wrong != 0)
    fail($sformatf("level hold: %0d frames left wrong without the abort flag in lock", wrong));
  if (missing != 0)
    fail($sformatf("level hold: %0d of the frames begun %.0f symbols after lock did not leave clean",
                   missing, rule_window));
endtask
