module rdm_commit_formal
  import rdm_pkg::*;
#(
    parameter  int LANES           = TM_LANES,
    parameter  int FRONT_LAT       = 6,
    parameter  int DECIM_BASE_LAT  = 1,
    parameter  int DECIM_STAGE_LAT = 6,
    parameter  int DEROT_LAT       = 11,
    parameter  int MFILT_LAT       = 10,
    parameter  int HOLD_VECTORS    = 4,
    parameter  int IDLE_BOUND      = 2 * HOLD_VECTORS + 6,
    localparam int COUNT_W         = $clog2(LANES + 1),
    localparam int LEN_W           = 14
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_req,
    input logic                       i_sync_lock,
    input dropout_t                   i_dropout,
    input logic       [   STEP_W-1:0] i_step,
    input logic       [   STEP_W-1:0] i_step_active,
    input decim_cfg_t                 i_decim,
    input decim_cfg_t                 i_decim_active,
    input logic                       i_bank,
    input logic                       i_spare_free,
    input logic                       i_next_sym_valid,
    input logic       [         31:0] i_next_sym,
    input logic       [    LEN_W-1:0] i_frame_len,
    input logic                       i_arm,
    input logic       [         31:0] i_arm_sym,
    input logic                       i_out_valid,
    input logic       [         31:0] i_out_sym,
    input logic       [WORD_SYMS-1:0] i_out_flush,
    input logic                       i_place_valid,
    input logic       [         31:0] i_strobe_cnt,
    input logic       [  COUNT_W-1:0] i_count,
    input logic                       i_parity,
    input logic                       i_switch_done
);

  commit_apply_t              apply;
  logic                       apply_now;
  logic                       ictl_switch_early;
  logic                       ictl_switch;
  logic          [STEP_W-1:0] switch_step;
  logic          [      31:0] switch_strobe;
  logic                       decim_flush;
  logic                       rescale;
  logic signed   [       3:0] rescale_shift;
  logic                       ted_hold;
  logic                       sync_cut;
  logic                       arm_hold;
  commit_stat_t               stat;

  rdm_commit #(
      .LANES          (LANES),
      .FRONT_LAT      (FRONT_LAT),
      .DECIM_BASE_LAT (DECIM_BASE_LAT),
      .DECIM_STAGE_LAT(DECIM_STAGE_LAT),
      .DEROT_LAT      (DEROT_LAT),
      .MFILT_LAT      (MFILT_LAT),
      .HOLD_VECTORS   (HOLD_VECTORS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req           (i_req),
      .i_sync_lock     (i_sync_lock),
      .i_dropout       (i_dropout),
      .i_step          (i_step),
      .i_step_active   (i_step_active),
      .i_decim         (i_decim),
      .i_decim_active  (i_decim_active),
      .i_bank          (i_bank),
      .i_spare_free    (i_spare_free),
      .i_next_sym_valid(i_next_sym_valid),
      .i_next_sym      (i_next_sym),
      .i_frame_len     (i_frame_len),
      .i_arm           (i_arm),
      .i_arm_sym       (i_arm_sym),
      .i_out_valid     (i_out_valid),
      .i_out_sym       (i_out_sym),
      .i_out_flush     (i_out_flush),
      .i_place_valid   (i_place_valid),
      .i_strobe_cnt    (i_strobe_cnt),
      .i_count         (i_count),
      .i_parity        (i_parity),
      .i_switch_done   (i_switch_done),
      .o_apply         (apply),
      .o_apply_now     (apply_now),
      .o_ictl_switch   (ictl_switch_early),
      .o_switch_step   (switch_step),
      .o_switch_strobe (switch_strobe),
      .o_decim_flush   (decim_flush),
      .o_rescale       (rescale),
      .o_rescale_shift (rescale_shift),
      .o_ted_hold      (ted_hold),
      .o_sync_cut      (sync_cut),
      .o_arm_hold      (arm_hold),
      .o_stat          (stat)
  );

  // the request level that rdm_ictl registers from the port
  always_ff @(posedge i_clk) begin
    ictl_switch <= i_rst_n && ictl_switch_early;
  end

  // out of lock, without new requests and with the inactive bank out of the chain, the unit
  // goes idle within IDLE_BOUND clocks, which covers a decimation hold in flight and a second
  // one for the request pending behind it
  logic              busy;
  logic              unlocked_wait;
  logic [       4:0] wait_r;
  logic              start_wait_r;
  logic              switching_r;
  logic [STEP_W-1:0] step_r;
  logic              init_r = 1'b1;

  // ST_FLIGHT and ST_DRAIN of the unit, which the formal front end cannot reach through the
  // hierarchy
  localparam logic [2:0] FLIGHT = 3'd2;
  localparam logic [2:0] DRAIN = 3'd4;

  assign busy = stat.pending || stat.in_flight;
  assign unlocked_wait = busy && !i_sync_lock && !i_req && i_place_valid && i_spare_free;

  always_ff @(posedge i_clk) begin
    init_r       <= 1'b0;
    start_wait_r <= i_rst_n && stat.pending && !stat.in_flight && i_spare_free
        && !u_dut.bank_settle;
    switching_r  <= i_rst_n && ictl_switch;
    step_r       <= switch_step;
    if (!i_rst_n || !unlocked_wait) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // Commit in lock: a flywheel that arms its next start and moves it on by one frame length,
  // strobes that advance by the placements of rdm_ictl, and a bank that flips within 8
  // clocks of its strobe.
  localparam int FRAME_MIN = 16 + HDR_SYMS + 1;
  localparam int FLIP_WAIT = 8;
  localparam logic [31:0] LEAD = 32'((FRONT_LAT + DECIM_BASE_LAT + DECIM_STAGE_LAT * DECIM_STAGES
      + DEROT_LAT + MFILT_LAT + 5) * LANES);
  localparam commit_apply_t ALL_GROUPS = '1;

  logic [          31:0] placed;
  logic [          31:0] start_placed_r;
  logic [          31:0] next_sym_r;
  logic [          31:0] strobe_cnt_r;
  logic [   COUNT_W-1:0] count_r;
  logic [     LEN_W-1:0] frame_len_r;
  logic                  arm_r;
  logic                  bank_r;
  logic                  flip_wait_r;
  logic [           3:0] flip_count_r;
  logic                  in_flight_r;
  logic                  switch_r;
  logic                  run_r;
  commit_apply_t         applied_r;
  logic [          31:0] target_r;
  logic [          31:0] next_before_r;
  logic                  find_r;
  logic                  start_r;
  logic                  bank_fire_ok_r;
  logic                  ted_fire_ok_r;
  logic                  other_fire_ok_r;
  logic [           3:0] out_syms;
  logic                  done_r;
  commit_apply_t         upstream;
  logic signed   [ 15:0] gap_r;
  logic signed   [ 15:0] gap_nxt;
  logic                  placing_target;

  // frames between the next unarmed start and the target, while the target is not armed
  assign placing_target = 3'(u_dut.state_r) == 3'd1
      || (3'(u_dut.state_r) == FLIGHT && (u_dut.left_r.bank || u_dut.bank_wait_r));

  // the same distance in symbols, kept by adds so that the proof needs no multiply
  logic [31:0] grid_r;
  logic [31:0] grid_nxt;

  always_comb begin
    gap_nxt  = gap_r;
    grid_nxt = grid_r;
    if (u_dut.start) begin
      gap_nxt  = '0;
      grid_nxt = '0;
    end else if (3'(u_dut.state_r) == 3'd1 && u_dut.find_done) begin
      gap_nxt = gap_r;
    end else if (3'(u_dut.state_r) == 3'd1 && i_next_sym_valid && u_dut.armed_past) begin
      gap_nxt  = '0;
      grid_nxt = '0;
    end else if (3'(u_dut.state_r) == 3'd1 && i_next_sym_valid && u_dut.too_close) begin
      gap_nxt  = gap_r + 1'b1;
      grid_nxt = grid_r + 32'(i_frame_len);
    end else if (3'(u_dut.state_r) == 3'd1 && i_arm && i_arm_sym == u_dut.target_r) begin
      gap_nxt  = gap_r + 1'b1;
      grid_nxt = grid_r + 32'(i_frame_len);
    end
    if (i_arm) begin
      gap_nxt  = gap_nxt - 1'b1;
      grid_nxt = grid_nxt - 32'(i_frame_len);
    end
    // the count ends with the bank flip, after which the target may be armed
    if (!u_dut.start && !placing_target) begin
      gap_nxt  = gap_r;
      grid_nxt = grid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r  <= '0;
      grid_r <= '0;
    end else begin
      gap_r  <= gap_nxt;
      grid_r <= grid_nxt;
    end
  end

  // a commit started in lock that has kept lock and seen no dropout, for the simulation checks
  logic clean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_r <= 1'b0;
    end else if (u_dut.start) begin
      clean_r <= i_sync_lock && !u_dut.decim_change && !i_dropout.active;
    end else if (!i_sync_lock || i_dropout.active) begin
      clean_r <= 1'b0;
    end
  end

  assign upstream = applied_r | apply;

  assign placed = i_strobe_cnt + 32'(i_count);

  always_comb begin
    out_syms = '0;
    for (int k = 0; k < WORD_SYMS; k++) out_syms = out_syms + 4'(!i_out_flush[k]);
  end

  always_ff @(posedge i_clk) begin
    run_r           <= i_rst_n;
    done_r          <= i_rst_n && stat.done;
    next_sym_r      <= i_next_sym;
    strobe_cnt_r    <= i_strobe_cnt;
    count_r         <= i_count;
    frame_len_r     <= i_frame_len;
    arm_r           <= i_arm;
    bank_r          <= i_bank;
    in_flight_r     <= i_rst_n && stat.in_flight;
    switch_r        <= i_rst_n && ictl_switch;
    target_r        <= u_dut.target_r;
    next_before_r   <= i_next_sym;
    find_r          <= i_rst_n && 3'(u_dut.state_r) == 3'd1;
    start_r         <= i_rst_n && u_dut.start;
    bank_fire_ok_r  <= i_next_sym == u_dut.target_r && !i_arm;
    ted_fire_ok_r   <= i_switch_done;
    other_fire_ok_r <= i_out_valid && $signed(i_out_sym + 32'(out_syms) - u_dut.target_r) > 0;
    if (i_rst_n && u_dut.start) start_placed_r <= placed;
    if (!i_rst_n || u_dut.start) begin
      applied_r <= '0;
    end else begin
      applied_r <= applied_r | apply;
    end
    if (!i_rst_n) begin
      flip_wait_r  <= 1'b0;
      flip_count_r <= '0;
    end else if (apply.bank) begin
      flip_wait_r  <= 1'b1;
      flip_count_r <= '0;
    end else if (i_bank != bank_r) begin
      flip_wait_r <= 1'b0;
    end else if (flip_wait_r) begin
      flip_count_r <= flip_count_r + 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // The alternation of on-time and mid-symbol instants breaks only at a dropout, which ends
  // a commit, so breaks are left free while no commit is being placed.
  always_comb begin
    if (i_place_valid && i_count != '0 && 3'(u_dut.state_r) != 3'd0)
      assume (i_parity == u_dut.next_parity_r);
  end

`ifdef FORMAL_LOCKED
  always_comb begin
    // the frames before each target leave the chain at once
    assume (i_spare_free);
    assume (i_sync_lock);
    assume (!i_dropout.active);
    assume (i_decim.stages == i_decim_active.stages);
    assume (i_next_sym_valid);
    assume (i_frame_len >= LEN_W'(FRAME_MIN));
    if (i_arm) assume (i_arm_sym == i_next_sym && !arm_hold);
    // Symbol and strobe numbers stay below 2^23 and 2^24, so the proof leaves out their wrap.
    assume (i_next_sym < 32'd8388608 && i_strobe_cnt < 32'd16777216);

    // The next unarmed start stays within 2,048 symbols behind the placed strobes, counted
    // on the strobe grid of its skew. The skew moves by one at a break of the alternation,
    // so it is kept within 2^20 of zero.
    assume ($signed({i_next_sym[30:0], 1'b0} + u_dut.skew_r - placed) >= -32'sd4096);
    assume ($signed(u_dut.skew_r) < 32'sd1048576 && $signed(u_dut.skew_r) > -32'sd1048576);
    if (i_out_valid) begin
      assume ($signed(i_out_sym + 32'(out_syms) - i_next_sym) <= 0);
      assume ($signed(i_out_sym + 32'(out_syms) - i_next_sym) >= -32'sd16777216);
    end
    assume (i_count <= COUNT_W'(LANES));
    if (i_switch_done) begin
      assume (ictl_switch && i_place_valid);
      assume (switch_strobe - i_strobe_cnt < 32'(i_count));
    end
    if (!init_r) begin
      assume (i_frame_len == frame_len_r);
      assume (i_next_sym == next_sym_r + (arm_r ? 32'(frame_len_r) : 32'd0));
      if (i_place_valid) assume (i_strobe_cnt == strobe_cnt_r + 32'(count_r));
      if (!i_place_valid) assume (i_strobe_cnt == strobe_cnt_r && i_count == count_r);
      if (!flip_wait_r) assume (i_bank == bank_r);
      if (flip_wait_r && flip_count_r == 4'(FLIP_WAIT - 1)) assume (i_bank != bank_r);
    end
  end

  always_comb begin
    if (i_rst_n && !init_r && run_r) begin
      // no cut, flush or immediate apply in lock without a change of decimation
      assert (!sync_cut && !decim_flush && !apply_now);
      if (start_r) assert (apply == '0);

      // the target starts at the next unarmed frame start and moves one frame at a time
      if (start_r) assert (u_dut.target_r == next_before_r);
      if (find_r) begin
        assert (u_dut.target_r == target_r || u_dut.target_r == target_r + 32'(frame_len_r)
                || u_dut.target_r == next_before_r);
      end

      // the target lies on the frame grid of the flywheel
      if (placing_target) begin
        assert (u_dut.target_r == i_next_sym + grid_r);
        assert (gap_r >= -16'sd1 && gap_r <= 16'sd64);
      end
      if (3'(u_dut.state_r) == FLIGHT && placing_target) assert (gap_r >= 0);
      if (3'(u_dut.state_r) == 3'd1) begin
        assert ($signed({u_dut.target_r[30:0], 1'b0} + u_dut.skew_r - u_dut.threshold_r)
                < $signed(32'(i_frame_len) << 2) || gap_r <= 0);
      end

      // the switch is the on-time strobe of the target, at least the lead after the start
      if (3'(u_dut.state_r) == 3'd1 || 3'(u_dut.state_r) == FLIGHT) begin
        assert (u_dut.threshold_r == start_placed_r + LEAD);
        assert (start_placed_r <= placed);
      end
      if (3'(u_dut.state_r) == FLIGHT) begin
        assert ($signed({u_dut.target_r[30:0], 1'b0} + u_dut.skew_r - u_dut.threshold_r) >= 0);
        assert (switch_strobe == {u_dut.target_r[30:0], 1'b0} + u_dut.skew_r);
      end
      if (ictl_switch && !switch_r) begin
        assert (switch_strobe == {u_dut.target_r[30:0], 1'b0} + u_dut.skew_r);
        assert ($signed(switch_strobe - start_placed_r - LEAD) >= 0);
        assert ($signed(u_dut.target_r - i_next_sym) >= 0);
      end

      // bank before the target is armed, and the target armed with the new bank only
      assert (flip_count_r < 4'(FLIP_WAIT));
      if (flip_wait_r) begin
        assert (3'(u_dut.state_r) == FLIGHT && u_dut.bank_wait_r && !u_dut.left_r.bank);
        assert (bank_r == u_dut.bank_from_r);
      end
      if (3'(u_dut.state_r) == FLIGHT && u_dut.left_r.bank) begin
        assert (!flip_wait_r && !u_dut.bank_wait_r && i_bank == u_dut.bank_from_r);
      end
      if (3'(u_dut.state_r) == FLIGHT && u_dut.bank_wait_r && i_bank == u_dut.bank_from_r) begin
        assert (flip_wait_r || apply.bank);
      end
      if (3'(u_dut.state_r) == FLIGHT && !u_dut.left_r.bank && !u_dut.bank_wait_r) begin
        assert (i_bank != u_dut.bank_from_r);
      end
      if (in_flight_r && apply.bank) assert (bank_fire_ok_r);
      if (3'(u_dut.state_r) == FLIGHT && i_arm && i_arm_sym == u_dut.target_r) begin
        assert (!u_dut.left_r.bank && i_bank != u_dut.bank_from_r);
      end

      // ted with the switch, and the rest when the target start leaves the synchronizer
      if (in_flight_r && apply.ted) assert (ted_fire_ok_r);
      if (in_flight_r && apply.ted) begin
        assert (upstream.front && upstream.decim && upstream.derot && upstream.mfilt);
      end
      if (in_flight_r && apply.other) assert (other_fire_ok_r);

      // done only when every group has applied once
      assert (!u_dut.finish_r
              && (3'(u_dut.state_r) <= FLIGHT || 3'(u_dut.state_r) == DRAIN));
      if (3'(u_dut.state_r) == FLIGHT) assert (u_dut.left_r.other);
      if (3'(u_dut.state_r) != FLIGHT) assert (!u_dut.bank_wait_r);
      if (3'(u_dut.state_r) == FLIGHT) assert (upstream == commit_apply_t'(~u_dut.left_r));
      if (3'(u_dut.state_r) == 3'd1) assert (upstream == '0);
      if (stat.done && !done_r) assert (upstream == ALL_GROUPS);
    end
  end

  // the depth reaches the switch, the ted strobe and the end of the commit
  always_comb begin
    if (i_rst_n && !init_r && run_r) begin
      cover (ictl_switch && !switch_r);
      cover (in_flight_r && apply.ted);
      cover (in_flight_r && apply.other);
      cover (stat.done && !done_r && upstream == ALL_GROUPS);
    end
  end
`elsif FORMAL_PROGRESS
  // the bound holds once no frame of the inactive bank is left in the chain
  always_comb begin
    assume (i_spare_free);
    if (i_rst_n && !init_r) assert (wait_r < IDLE_BOUND);
  end
`else
  always_comb begin
    if (i_rst_n && !init_r) begin
      // one commit at a time, and done only when nothing is left
      assert (!(stat.done && busy));
      if (start_wait_r) assert (!stat.pending);

      // a commit starts only with the inactive bank out of the chain and settled
      if (u_dut.start) assert (i_spare_free && !u_dut.bank_settle);
      if (3'(u_dut.state_r) == DRAIN) assert (!stat.done && u_dut.left_r == '0);

      // a group applies at most once per commit
      if (3'(u_dut.state_r) == FLIGHT) assert ((u_dut.fire & ~u_dut.left_r) == '0);

      // the switch is requested only while its commit is placed, and its step holds
      if (ictl_switch) assert (3'(u_dut.state_r) == FLIGHT && u_dut.left_r.ted);
      if (switching_r && ictl_switch) assert (switch_step == step_r);
      assert (ictl_switch == u_dut.switch_r);
    end
  end
`endif
`else
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stat.done && busy));

  a_pending_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stat.pending && !stat.in_flight && i_spare_free && !u_dut.bank_settle |=> !stat.pending);

  a_switch_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ictl_switch |-> 3'(u_dut.state_r) == FLIGHT && u_dut.left_r.ted);

  a_switch_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ictl_switch == u_dut.switch_r);

  a_lock_no_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_r && clean_r |-> apply == '0 && !sync_cut && !decim_flush);

  a_lock_target_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_r && clean_r |-> u_dut.target_r == next_before_r);

  a_lock_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ictl_switch && !switch_r && clean_r |-> switch_strobe == {u_dut.target_r[30:0], 1'b0}
        + u_dut.skew_r && $signed(switch_strobe - start_placed_r - LEAD) >= 0);

  a_lock_ted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight_r && apply.ted && clean_r |-> ted_fire_ok_r && upstream.front && upstream.decim
        && upstream.derot && upstream.mfilt);

  a_lock_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight_r && apply.other && clean_r |-> other_fire_ok_r);

  a_lock_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stat.done && !done_r && clean_r |-> upstream == ALL_GROUPS);

  a_unlocked_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    unlocked_wait [* IDLE_BOUND-1] |=> !unlocked_wait);
`endif

endmodule
