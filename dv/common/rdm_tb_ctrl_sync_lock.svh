// frame lock given up when the frames are gone or misplaced, at the reset thresholds

localparam int SYNC_LOCK_FIELD = 4;
localparam logic [1:0] SYNC_STATE_LOCK = 2'd2;

longint sync_lock_losses;
longint sync_lock_hdr_fail;
longint sync_lock_uw_miss;
longint sync_lock_slips;

task automatic sync_lock_counters(output longint losses, output longint hdr_fail,
                                  output longint uw_miss, output longint slips);
  logic [31:0] value;
  read_counter(CNT_SYNC_LOCK_LOSS, value);
  losses = longint'(value);
  read_counter(CNT_SYNC_HDR_FAIL, value);
  hdr_fail = longint'(value);
  read_counter(CNT_SYNC_HDR_MISM, value);
  hdr_fail += longint'(value);
  read_counter(CNT_SYNC_UW_MISS, value);
  uw_miss = longint'(value);
  read_counter(CNT_SYNC_SLIP, value);
  slips = longint'(value);
endtask

task automatic sync_lock_mark();
  sync_lock_counters(sync_lock_losses, sync_lock_hdr_fail, sync_lock_uw_miss, sync_lock_slips);
endtask

// clean frames at the port that the channel began from frame first on
task automatic sync_lock_frames_from(longint first, int frames, longint clocks, string what);
  longint clean, limit, losses, hdr_fail, uw_miss, slips;
  logic [31:0] lock;
  int seen;
  clean = rdm_dpi_sb_get("frames");
  limit = clocks;
  seen = 0;
  while (seen < frames && limit > 0) begin
    @(posedge clk);
    limit--;
    if (rdm_dpi_sb_get("frames") != clean) begin
      clean = rdm_dpi_sb_get("frames");
      if (rdm_dpi_sb_get("last_number") >= first) seen++;
    end
  end
  apb.read(REG_LOCK, lock);
  sync_lock_counters(losses, hdr_fail, uw_miss, slips);
  $display("%s: %0d clean frames from frame %0d, LOCK 0x%08h, since the event %0d lock losses, %0d header failures, %0d unique-word misses, %0d slips",
           what, seen, first, lock, losses - sync_lock_losses, hdr_fail - sync_lock_hdr_fail,
           uw_miss - sync_lock_uw_miss, slips - sync_lock_slips);
  if (seen < frames)
    fail($sformatf("%s: %0d clean frames expected within %0d clocks, %0d seen", what, frames,
                   clocks, seen));
  if (losses == sync_lock_losses) fail($sformatf("%s: frame lock was never given up", what));
  if (lock[SYNC_LOCK_FIELD+:2] != SYNC_STATE_LOCK) fail($sformatf("%s: no frame lock at the end", what));
endtask

// the input frame from which the channel takes its next format, with a request ahead of it
task automatic sync_lock_switch(longint n0, int ahead, int new_len, bit commit);
  wait_input_frame(n0 - longint'(ahead), 0.5);
  if (commit) begin
    apb.write(REG_FRAME_LEN, {4'h0, 12'(new_len), 9'h0, 7'(uw_len)});
    commit_now();
  end
  wait_input_frame(n0 - 1, 0.0);
  rdm_dpi_frame_set("data_len", new_len);
  rdm_dpi_frame_apply();
endtask

// Cases:
//   fade   signal off with the noise still on and valid high, then back
//   format data length committed in lock, the channel switching frames later
//   late   one frame shorter by 49 symbols, so the flywheel sits in the header after it
task automatic ctl_test_sync_lock();
  string which;
  real baud, bound, bound_symbols;
  int fade_clocks, ahead, new_len;
  longint n0;
  if (!$value$plusargs("case=%s", which)) which = "fade";
  baud = LANES == TM_LANES ? 600.0 : 2400.0;
  void'($value$plusargs("baud=%f", baud));
  fade_clocks = 10000;
  void'($value$plusargs("fade_clocks=%d", fade_clocks));
  ahead = 3;
  void'($value$plusargs("ahead=%d", ahead));
  new_len = data_len + 233;
  void'($value$plusargs("new_len=%d", new_len));
  bound_symbols = 20000.0;
  void'($value$plusargs("bound_symbols=%f", bound_symbols));

  // synchronizer thresholds at their reset values
  sync_check = 'h2000;
  sync_search = 'hCC00;
  obuf_check_on = 1'b0;
  ctl_start(baud * 1e6, 0, esn0_db, ctl_bnt);
  ctl_frames(4, 20000.0);
  // lock, carrier and timing acquisition after the event, with frames to spare
  bound = bound_symbols * ctl_sps_in / real'(LANES) + 12.0 * real'(ctl_frame_clocks);
  sync_lock_mark();

  case (which)
    "fade": begin
      rdm_dpi_fade(0.0);
      repeat (fade_clocks) @(posedge clk);
      rdm_dpi_fade(1.0);
      n0 = rdm_dpi_tx_frames() + 1;
      sync_lock_frames_from(n0, 3, longint'(bound), "fade");
    end
    "format": begin
      n0 = rdm_dpi_tx_frames() + longint'(ahead) + 1;
      sync_lock_switch(n0, ahead, new_len, 1'b1);
      data_len = new_len;
      ctl_frame_clocks = longint'(real'(rdm_dpi_frame_length()) * ctl_sps_in / real'(LANES)) + 8;
      sync_lock_frames_from(n0, 3, longint'(bound), "format");
    end
    "late": begin
      n0 = rdm_dpi_tx_frames() + 2;
      sync_lock_switch(n0, 1, data_len - 49, 1'b0);
      wait_input_frame(n0, 0.0);
      rdm_dpi_frame_set("data_len", data_len);
      rdm_dpi_frame_apply();
      sync_lock_frames_from(n0 + 1, 3, longint'(bound), "late");
    end
    default: fail($sformatf("unknown sync_lock case %s", which));
  endcase
endtask
