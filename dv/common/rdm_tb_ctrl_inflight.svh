// frames in flight at a dropout or a fade

// Each loss of frame lock, and each fall of timing lock in frame lock, must be marked on the first
// word received after it, as that word leaves the synchronizer and again as it leaves the
// carrier's feedforward section. A dropout's loss carries the dropout mark as well. Words are
// counted at both ends of each section, so a mark is checked against the index of the word it
// was made for.
rdm_boundary b_loss = new("loss-mark");
longint ctl_sync_in;
longint ctl_sync_out;
longint ctl_car_in;
longint ctl_car_out;
longint ctl_sync_due[$];
longint ctl_car_due[$];
longint ctl_sync_marks;
longint ctl_car_marks;
longint ctl_sync_losses;
bit ctl_timing_was;
bit ctl_cut_due[$];

always @(posedge clk) begin
  if (!rst_n) begin
    ctl_sync_in  = 0;
    ctl_sync_out = 0;
    ctl_car_in   = 0;
    ctl_car_out  = 0;
    ctl_sync_due.delete();
    ctl_car_due.delete();
    ctl_cut_due.delete();
    ctl_timing_was = 1'b0;
  end else begin
    // synchronizer, where losses owed to the same word make one mark
    if (u_dut.u_top.u_sync.evt.lock_loss || (ctl_timing_was && !u_dut.u_top.u_sync.i_timing_lock
                                              && u_dut.u_top.u_sync.o_stat.lock)) begin
      longint due;
      bit cut_now;
      due = ctl_sync_in + longint'(u_dut.u_top.u_sync.i_valid);
      cut_now = u_dut.u_top.u_sync.i_dropout.start && u_dut.u_top.u_sync.evt.lock_loss;
      if (ctl_sync_due.size() != 0 && ctl_sync_due[$] == due) begin
        ctl_cut_due[$] = ctl_cut_due[$] || cut_now;
      end else begin
        ctl_sync_due.push_back(due);
        ctl_cut_due.push_back(cut_now);
        ctl_sync_losses++;
      end
    end
    ctl_timing_was = u_dut.u_top.u_sync.i_timing_lock;
    if (u_dut.u_top.u_sync.o_loss_mark) begin
      b_loss.compare(u_dut.u_top.u_sync.o_valid && ctl_sync_due.size() != 0
                     && ctl_sync_due[0] == ctl_sync_out
                     && u_dut.u_top.u_sync.o_cut_mark == ctl_cut_due[0],
                     $sformatf("cycle %0d synchronizer word %0d marked (dropout %b), %0d due",
                               cycle, ctl_sync_out, u_dut.u_top.u_sync.o_cut_mark,
                               ctl_sync_due.size() != 0 ? ctl_sync_due[0] : -1));
      if (ctl_sync_due.size() != 0) begin
        void'(ctl_sync_due.pop_front());
        void'(ctl_cut_due.pop_front());
      end
      ctl_sync_marks++;
    end else if (u_dut.u_top.u_sync.o_valid && ctl_sync_due.size() != 0
                 && ctl_sync_due[0] == ctl_sync_out) begin
      b_loss.compare(1'b0, $sformatf("cycle %0d synchronizer word %0d left without its mark",
                                     cycle, ctl_sync_out));
      void'(ctl_sync_due.pop_front());
      void'(ctl_cut_due.pop_front());
    end
    if (u_dut.u_top.u_sync.i_valid) ctl_sync_in++;
    if (u_dut.u_top.u_sync.o_valid) ctl_sync_out++;

    // carrier feedforward section
    if (u_dut.u_top.u_carrier.i_valid && u_dut.u_top.u_carrier.i_loss_mark)
      ctl_car_due.push_back(ctl_car_in);
    if (u_dut.u_top.u_carrier.o_ff_loss_mark) begin
      b_loss.compare(u_dut.u_top.u_carrier.o_ff_valid && ctl_car_due.size() != 0
                     && ctl_car_due[0] == ctl_car_out,
                     $sformatf("cycle %0d feedforward word %0d marked, %0d due", cycle,
                               ctl_car_out, ctl_car_due.size() != 0 ? ctl_car_due[0] : -1));
      if (ctl_car_due.size() != 0) void'(ctl_car_due.pop_front());
      ctl_car_marks++;
    end else if (u_dut.u_top.u_carrier.o_ff_valid && ctl_car_due.size() != 0
                 && ctl_car_due[0] == ctl_car_out) begin
      b_loss.compare(1'b0, $sformatf("cycle %0d feedforward word %0d left without its mark",
                                     cycle, ctl_car_out));
      void'(ctl_car_due.pop_front());
    end
    if (u_dut.u_top.u_carrier.i_valid) ctl_car_in++;
    if (u_dut.u_top.u_carrier.o_ff_valid) ctl_car_out++;
  end
end

// A dropout a few symbols into a frame, with the DROPOUT register at its reset value. The frames
// received whole before the gap are still in the synchronizer's output delay and the carrier's
// line when the cut is made, and each of them must leave matched, clean and without the abort
// flag. In the gateway the equalizer is first brought to decision-directed adaptation on the
// channel of the run. The chain loses about 20 symbols at the stop, so with +last_may_abort the
// last frame before the cut, which may then end after the chain's cut, may also leave aborted;
// it must never leave with bit errors and without the abort flag.
//
// With +fade_cut the input is not stopped but faded to silence with valid high for the same
// +gap clocks. Frame lock is then lost on missed unique words or headers, a while after the fade,
// and the frames received whole before the fade are judged in the same way.
//
// With +cut_last the run stops the input once at each symbol from +cut_sym to +cut_last in turn,
// each time after the equalizer and the loops have settled again, and judges the last frame
// before every stop as with +last_may_abort.
task automatic ctl_test_dropout_inflight();
  real baud;
  int cut_sym, cut_last, gap, settle, after_frames, eq_frames, cuts;
  bit last_may_abort;
  string results[$];
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  cut_sym = 24;
  gap = 6000;
  settle = 40000;
  after_frames = 2;
  eq_frames = 400;
  void'($value$plusargs("baud=%f", baud));
  void'($value$plusargs("cut_sym=%d", cut_sym));
  void'($value$plusargs("gap=%d", gap));
  void'($value$plusargs("settle_syms=%d", settle));
  void'($value$plusargs("after_frames=%d", after_frames));
  void'($value$plusargs("eq_frames=%d", eq_frames));
  last_may_abort = $test$plusargs("last_may_abort");
  cut_last = cut_sym;
  if ($value$plusargs("cut_last=%d", cut_last)) last_may_abort = 1'b1;
  ctl_dropout_limit = 4096;
  obuf_check_on = 1'b0;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  ctl_frames(4, 20000.0);

  cuts = 0;
  for (int cut = cut_sym; cut <= cut_last; cut++) begin
    string result;
    ctl_inflight_cut(cut, gap, settle, after_frames, eq_frames, last_may_abort, result);
    results.push_back(result);
    cuts++;
  end
  if (cuts > 1)
    foreach (results[i]) $display("inflight: stop at symbol %0d: %s", cut_sym + i, results[i]);

  b_loss.report();
  $display("inflight: %0d stops, %0d losses of lock, %0d marks at the synchronizer and %0d at the feedforward section",
           cuts, ctl_sync_losses, ctl_sync_marks, ctl_car_marks);
  if (b_loss.mismatches != 0 || ctl_sync_losses < cuts || ctl_sync_marks != ctl_sync_losses
      || ctl_car_marks != ctl_sync_losses || ctl_sync_due.size() != 0 || ctl_car_due.size() != 0)
    fail("inflight: a loss of lock was not marked on the first word received after it");
  ctl_check_counters();
endtask

// one stop at symbol cut_sym of a frame, with the frames around it judged
task automatic ctl_inflight_cut(int cut_sym, int gap, int settle, int after_frames, int eq_frames,
                                bit last_may_abort, output string result);
  real after, period, t;
  longint cut_frame, first_frame, watched, limit, late, late_errors, closed_from;
  longint matched[$];
  longint matched_errors[$];
  logic [31:0] abort_before, abort_after, restart_before, restart_after, state;
  bit watching;
  string last_kind;

  // decision-directed equalizer
  if (LANES == GW_LANES) begin
    state = 0;
    for (int i = 0; i < eq_frames && !state[0]; i++) begin
      ctl_frames(1, 0.0);
      apb.read(REG_EQ_STATE, state);
    end
    $display("inflight: EQ_STATE 0x%08h after %0d frames", state, llr_sink.frames);
    if (!state[0]) fail("inflight: the equalizer did not reach decision-directed adaptation");
  end
  ctl_frames(settle / rdm_dpi_frame_length() + 1, 0.0);

  // the cut, a few symbols into the next frame that starts
  rdm_dpi_sb_clear();
  closed_from = rdm_dpi_sb_closed();
  first_frame = rdm_dpi_sb_get("last_number") + 1;
  read_counter(CNT_OBUF_FRAME_ABORT, abort_before);
  read_counter(CNT_EQ_RESTART, restart_before);
  after = real'(rdm_dpi_samples());
  period = rdm_ctrl_symbol_period() * real'(rdm_dpi_frame_length());
  cut_frame = longint'($floor((after - rdm_ctrl_symbol_time(0)) / period)) + 1;
  t = rdm_ctrl_symbol_time(cut_frame * rdm_dpi_frame_length() + cut_sym);
  $display("inflight: input stops at symbol %0d of frame %0d, frames %0d to %0d received whole",
           cut_sym, cut_frame, first_frame, cut_frame - 1);

  // matched frames and their bit errors, from before the cut until frames begun after the gap
  // are out
  watching = 1'b1;
  fork
    begin
      longint count, bit_errors;
      count = rdm_dpi_sb_get("frames");
      bit_errors = rdm_dpi_sb_get("bit_errors");
      while (watching) begin
        @(posedge clk);
        if (rdm_dpi_sb_get("frames") != count) begin
          count = rdm_dpi_sb_get("frames");
          matched.push_back(rdm_dpi_sb_get("last_number"));
          matched_errors.push_back(rdm_dpi_sb_get("bit_errors") - bit_errors);
          bit_errors = rdm_dpi_sb_get("bit_errors");
        end
      end
    end
  join_none
  if ($test$plusargs("fade_cut")) begin
    while (real'(rdm_dpi_samples()) + real'(LANES) < t) @(posedge clk);
    $display("inflight: silent fade with valid high for %0d clocks at cycle %0d", gap, cycle);
    rdm_dpi_fade(0.0);
    repeat (gap) @(posedge clk);
    rdm_dpi_fade(1.0);
  end else begin
    ctl_dropout_at(t, gap);
  end
  limit = longint'(after_frames + 2) * ctl_frame_clocks + longint'(60000.0 * ctl_sps_in / real'(LANES));
  late = 0;
  while (late < after_frames && limit > 0) begin
    @(posedge clk);
    limit--;
    late = 0;
    foreach (matched[i]) if (matched[i] > cut_frame) late++;
  end
  watching = 1'b0;
  @(posedge clk);
  read_counter(CNT_OBUF_FRAME_ABORT, abort_after);
  read_counter(CNT_EQ_RESTART, restart_after);

  // results
  // The frames begun after the gap are counted for the re-acquisition only. In the gateway their
  // equalizer starts again from CMA, so their bit errors are printed and not judged here.
  watched = 0;
  late_errors = 0;
  foreach (matched[i]) begin
    if (matched[i] >= first_frame && matched[i] < cut_frame && matched_errors[i] == 0) watched++;
    if (matched[i] > cut_frame) late_errors += matched_errors[i];
  end
  $display("inflight: %0d of %0d frames received whole matched without a bit error, %0d begun after the gap with %0d bit errors, %0d aborted (counter %0d), %0d unmatched, %0d structure errors",
           watched, cut_frame - first_frame, late, late_errors, rdm_dpi_sb_get("aborted"),
           abort_after - abort_before, rdm_dpi_sb_get("unmatched"),
           rdm_dpi_sb_get("structure_errors"));
  $display("inflight: %0d equalizer restarts", restart_after - restart_before);
  last_kind = "did not leave";
  for (longint n = first_frame; n < cut_frame; n++) begin
    int errors_of;
    errors_of = -1;
    foreach (matched[i]) if (matched[i] == n) errors_of = int'(matched_errors[i]);
    if (n == cut_frame - 1) begin
      if (errors_of == 0) last_kind = "left clean";
      else if (errors_of > 0) last_kind = $sformatf("left with %0d bit errors and no abort flag", errors_of);
      else
        for (longint c = closed_from; c < rdm_dpi_sb_closed(); c++)
          if (rdm_dpi_sb_closed_kind(c) == CLOSED_ABORTED && rdm_dpi_sb_closed_number(c) == n)
            last_kind = "left aborted";
      if (errors_of < 0 && last_kind == "did not leave" && rdm_dpi_sb_get("aborted") != 0)
        last_kind = "did not leave matched, an aborted frame left";
    end
    if (errors_of < 0 && last_may_abort && n == cut_frame - 1 && rdm_dpi_sb_get("aborted") != 0)
      continue;
    if (errors_of != 0)
      fail($sformatf("inflight: frame %0d, received whole before the gap, %s", n,
                     errors_of < 0 ? "did not leave matched" :
                     $sformatf("left with %0d bit errors", errors_of)));
  end
  result = $sformatf("frame %0d, the last before the stop, %s", cut_frame - 1, last_kind);
  if (late < after_frames) fail("inflight: no re-acquisition after the gap");
  if (rdm_dpi_sb_get("unmatched") != 0 || rdm_dpi_sb_get("structure_errors") != 0)
    fail("inflight: a frame left spliced or partial");
  // a frame cut before its data is never admitted at the output buffer, while a fade leaves the
  // frame it falls in to the header check and the abort flag
  if (rdm_dpi_sb_get("aborted") > (cut_sym < uw_len + 96 && !$test$plusargs("fade_cut") ? 0 : 1)
      + int'(last_may_abort))
    fail($sformatf("inflight: %0d frames aborted", rdm_dpi_sb_get("aborted")));
  if (longint'(abort_after - abort_before) != rdm_dpi_sb_get("aborted"))
    fail($sformatf("inflight: %0d aborted frames at the port, counter %0d",
                   rdm_dpi_sb_get("aborted"), abort_after - abort_before));
endtask
