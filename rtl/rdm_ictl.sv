module rdm_ictl
  import rdm_pkg::*;
#(
    parameter  int LANES   = GW_LANES,
    localparam int BASE_W  = $clog2(LANES),
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  ictl_cfg_t                                   i_cfg,
    input  logic                                        i_valid,
    input  dropout_t                                    i_dropout,
    input  logic signed [       CORR_W-1:0]             i_corr,
    input  logic                                        i_switch,
    input  logic        [       STEP_W-1:0]             i_switch_step,
    input  logic        [             31:0]             i_switch_strobe,
    output logic                                        o_switch_done,
    output logic                                        o_place_valid,
    output logic        [      COUNT_W-1:0]             o_count,
    output logic                                        o_parity,
    output logic        [        LANES-1:0][BASE_W-1:0] o_base,
    output logic        [        LANES-1:0][  MU_W-1:0] o_mu,
    output logic        [             31:0]             o_strobe_cnt,
    output logic signed [CORR_W+BASE_W+5:0]             o_wsum,
    output ictl_evt_t                                   o_evt
);

  localparam int TAU_W = BASE_W + FRAC_W;
  localparam int POS_W = BASE_W + 2 + FRAC_W;
  localparam int SUM_W = STEP_W + 2;
  localparam int WIN = LOOP_DELAY - 2;
  localparam int INC_W = CORR_W + COUNT_W + 1;
  localparam int WSUM_W = CORR_W + BASE_W + 6;
  localparam int DIST_W = 32;
  localparam logic signed [SUM_W-1:0] STEP_MIN = SUM_W'(1) <<< FRAC_W;
  localparam logic signed [SUM_W-1:0] STEP_MAX = SUM_W'(5) <<< (FRAC_W - 1);

  typedef enum logic [1:0] {
    SW_IDLE  = 2'd0,
    SW_LOAD  = 2'd1,
    SW_ARMED = 2'd2,
    SW_LIVE  = 2'd3
  } switch_state_e;

  typedef struct packed {
    logic              clamped;
    logic [STEP_W-1:0] step;
  } step_t;

  function automatic step_t clamp_step(input logic [STEP_W-1:0] step,
                                       input logic signed [CORR_W-1:0] corr);
    logic signed [SUM_W-1:0] sum;
    step_t result;
    sum = $signed({2'b00, step}) + $signed({{(SUM_W - CORR_W) {corr[CORR_W-1]}}, corr});
    result.clamped = 1'b1;
    if (sum < STEP_MIN) begin
      result.step = STEP_MIN[STEP_W-1:0];
    end else if (sum > STEP_MAX) begin
      result.step = STEP_MAX[STEP_W-1:0];
    end else begin
      result.step = sum[STEP_W-1:0];
      result.clamped = 1'b0;
    end
    return result;
  endfunction

  // active step and rate switch request
  switch_state_e switch_state_r;
  switch_state_e switch_state_nxt;
  logic switch_r;
  logic switch_last_r;
  logic switch_req;
  logic withdraw;
  logic [STEP_W-1:0] switch_step_r;
  logic [DIST_W-1:0] switch_target_r;
  logic override_r;
  logic override_nxt;
  logic [STEP_W-1:0] active_step_r;
  logic [STEP_W-1:0] cfg_step_r;
  logic [STEP_W-1:0] step_a;
  logic [1:0] post_r;

  // The sequencer drives i_switch one clock ahead, so switch_r is the request level of this
  // clock and the port stays off the placement path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_r      <= 1'b0;
      switch_last_r <= 1'b0;
    end else begin
      switch_r      <= i_switch;
      switch_last_r <= switch_r;
    end
  end

  // A switch not yet applied is dropped when the request falls (the sequencer ended the
  // commit on a lock loss) or on a dropout, so that it cannot outlive its commit and
  // later bring back an old step.
  assign withdraw = (switch_state_r != SW_IDLE) && (!switch_r || i_dropout.active);
  assign switch_req = switch_r && !switch_last_r && !i_dropout.active && (switch_state_r == SW_IDLE);
  assign step_a = override_r ? active_step_r : i_cfg.step;

  // step pipeline
  step_t step_a_r;
  step_t step_b_r;
  logic [LANES:0][POS_W-1:0] mult_a_r;
  logic [LANES:0][POS_W-1:0] mult_b_r;
  logic clamp_a_r;
  logic clamp_b_r;

  always_ff @(posedge i_clk) begin
    step_a_r  <= clamp_step(step_a, i_corr);
    step_b_r  <= clamp_step(switch_step_r, i_corr);
    clamp_a_r <= step_a_r.clamped;
    clamp_b_r <= step_b_r.clamped;
    for (int j = 0; j <= LANES; j++) begin
      mult_a_r[j] <= POS_W'(step_a_r.step) * POS_W'(unsigned'(j));
      mult_b_r[j] <= POS_W'(step_b_r.step) * POS_W'(unsigned'(j));
    end
    cfg_step_r <= i_cfg.step;
  end

  // the limit belongs to the dropout watchdog, and only the dropout level is used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] unused_dropout_limit;
  logic        unused_dropout_start;
  assign unused_dropout_limit = i_cfg.dropout_limit;
  assign unused_dropout_start = i_dropout.start;
  /* verilator lint_on UNUSEDSIGNAL */

  // tau recurrence
  logic [TAU_W-1:0] tau_r;
  logic parity_r;
  logic held_r;
  logic primed_r;
  logic coast_r;
  logic coasting;
  logic placing;
  logic empty;
  logic use_b;
  logic live;
  logic signed [DIST_W-1:0] dist_r;
  logic [COUNT_W-1:0] split;
  logic [LANES:0][POS_W-1:0] mult_old;
  logic [POS_W-1:0] split_base;
  logic [LANES:0][POS_W-1:0] pos_old;
  logic [LANES:0][POS_W-1:0] pos;
  logic [LANES:0] beyond;
  logic [LANES:0] first;
  logic [COUNT_W-1:0] count;
  logic [TAU_W-1:0] tau_next;
  logic [LANES:0] coast_beyond;
  logic [LANES:0] coast_first;
  logic [COUNT_W-1:0] coast_count;
  logic [TAU_W-1:0] coast_tau;
  logic apply;

  // The first vector after reset or after a dropout is placed empty, because the
  // interpolator window would reach into a previous vector that was never received
  // or lies before the gap.
  assign placing = i_valid && held_r && !i_dropout.active;
  assign empty = !primed_r;

  // Vectors discarded at a dropout and the empty placement after it still advance
  // tau and the parity, so that the instant grid keeps its phase across them.
  assign coasting = (i_dropout.active && held_r) || (placing && empty && coast_r);

  // The a multiples trail an applied switch by two clocks, so the placements in
  // those clocks take the b multiples, which already hold the new step.
  assign use_b = post_r[0] || post_r[1];

  // Live is decoded from registers only. A dropout takes effect through placing and the
  // coast below, so the late dropout level never reaches the split.
  assign live = (switch_state_r == SW_LIVE) && switch_r && primed_r;

  always_comb begin
    for (int j = 0; j <= LANES; j++) begin
      mult_old[j] = use_b ? mult_b_r[j] : mult_a_r[j];
    end
  end

  always_comb begin
    split = COUNT_W'(LANES);
    if (live) begin
      if (dist_r < 0) begin
        split = '0;
      end else if (dist_r < LANES) begin
        split = COUNT_W'(unsigned'(dist_r));
      end
    end
  end

  function automatic logic [POS_W-1:0] pick(input logic [LANES:0][POS_W-1:0] multiples,
                                            input logic [COUNT_W-1:0] index);
    logic [POS_W-1:0] result;
    result = '0;
    for (int k = 0; k <= LANES; k++) begin
      if (index == COUNT_W'(unsigned'(k))) result = multiples[k];
    end
    return result;
  endfunction

  // offset selection of the two-part prefix
  assign split_base = pick(mult_old, split);

  always_comb begin
    for (int j = 0; j <= LANES; j++) begin
      pos_old[j] = POS_W'(tau_r) + mult_old[j];
    end
  end

  always_comb begin
    for (int j = 0; j <= LANES; j++) begin
      coast_beyond[j] = |pos_old[j][POS_W-1:TAU_W];
      if (COUNT_W'(unsigned'(j)) <= split) begin
        pos[j] = pos_old[j];
      end else begin
        pos[j] = POS_W'(tau_r) + split_base + pick(mult_b_r, COUNT_W'(unsigned'(j)) - split);
      end
      beyond[j] = |pos[j][POS_W-1:TAU_W];
    end
  end

  always_comb begin
    first = '0;
    coast_first = '0;
    for (int j = 1; j <= LANES; j++) begin
      first[j] = beyond[j] && !beyond[j-1];
      coast_first[j] = coast_beyond[j] && !coast_beyond[j-1];
    end
  end

  always_comb begin
    count = '0;
    tau_next = '0;
    coast_count = '0;
    coast_tau = '0;
    for (int j = 1; j <= LANES; j++) begin
      count = count | ({COUNT_W{first[j]}} & COUNT_W'(unsigned'(j)));
      tau_next = tau_next | ({TAU_W{first[j]}} & pos[j][TAU_W-1:0]);
      coast_count = coast_count | ({COUNT_W{coast_first[j]}} & COUNT_W'(unsigned'(j)));
      coast_tau = coast_tau | ({TAU_W{coast_first[j]}} & pos_old[j][TAU_W-1:0]);
    end
  end

  assign apply = live && !empty && (split < count);

  // switch distance
  logic signed [DIST_W-1:0] dist_source;
  logic signed [DIST_W-1:0] dist_next;
  logic signed [DIST_W-1:0] dist_cand[LANES+1];

  assign dist_source = (switch_state_r == SW_LOAD) ? $signed(
      switch_target_r - o_strobe_cnt - DIST_W'(o_count)
  ) : dist_r;

  always_comb begin
    dist_next = dist_source;
    for (int j = 0; j <= LANES; j++) begin
      dist_cand[j] = dist_source - j;
      if (placing && !empty && first[j]) begin
        dist_next = dist_cand[j];
      end
    end
  end

  always_comb begin
    switch_state_nxt = switch_state_r;
    case (switch_state_r)
      SW_IDLE: begin
        if (switch_req) switch_state_nxt = SW_LOAD;
      end
      SW_LOAD:  switch_state_nxt = SW_ARMED;
      SW_ARMED: switch_state_nxt = SW_LIVE;
      SW_LIVE: begin
        if (placing && apply) switch_state_nxt = SW_IDLE;
      end
      default:  switch_state_nxt = SW_IDLE;
    endcase
    if (withdraw) switch_state_nxt = SW_IDLE;
  end

  always_comb begin
    override_nxt = override_r;
    if (i_cfg.step != cfg_step_r) override_nxt = 1'b0;
    if (placing && apply) override_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_state_r <= SW_IDLE;
      override_r <= 1'b0;
      post_r <= '0;
      dist_r <= '0;
    end else begin
      switch_state_r <= switch_state_nxt;
      override_r <= override_nxt;
      post_r <= {post_r[0], placing && apply};
      dist_r <= dist_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (switch_req) begin
      switch_step_r   <= i_switch_step;
      switch_target_r <= i_switch_strobe;
    end
    if (placing && apply) begin
      active_step_r <= switch_step_r;
    end
  end

  // hold step, the placed step averaged over about 2^HOLD_SHIFT placements from the
  // programmed step, so that the noise of the correction hardly reaches it
  localparam int HOLD_SHIFT = 14;
  localparam int HOLD_W = STEP_W + HOLD_SHIFT;

  logic [HOLD_W-1:0] hold_r;
  logic hold_ok_r;
  logic [LANES:0][POS_W-1:0] hold_mult_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      hold_ok_r <= 1'b0;
    end else begin
      if (placing && !empty && !apply) begin
        hold_ok_r <= 1'b1;
        if (hold_ok_r) begin
          hold_r <= hold_r + HOLD_W'(mult_old[1]) - (hold_r >> HOLD_SHIFT);
        end else begin
          hold_r <= HOLD_W'(step_a) << HOLD_SHIFT;
        end
      end

      // a new step starts a new average
      if ((placing && apply) || (i_cfg.step != cfg_step_r)) hold_ok_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j <= LANES; j++) begin
      hold_mult_r[j] <= POS_W'(hold_r >> HOLD_SHIFT) * POS_W'(unsigned'(j));
    end
  end

  // vector period, lost time and rejoin after a dropout
  localparam int SINCE_W = 6;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam int HALF_LANES = LANES / 2;

  logic [SINCE_W-1:0] since_r;
  logic [  SINCE_W:0] interval;
  logic [  SINCE_W:0] interval_r;
  logic [  SINCE_W:0] period_r;
  logic               period_ok_r;
  logic               period_hit;
  logic [  POS_W-1:0] period_inc;
  logic [  POS_W-1:0] inc_r;
  logic               overdue;
  logic [  POS_W-1:0] lost_r;
  logic [  POS_W-1:0] lost_sum;
  logic [  POS_W-1:0] lost_next;
  logic               rejoin;
  logic [  TAU_W-1:0] rejoin_tau;
  logic               rejoin_flip;

  assign interval = {1'b0, since_r} + 1'b1;

  // only a power-of-two interval seen twice in a row sets the period
  always_comb begin
    period_hit = 1'b0;
    period_inc = '0;
    for (int k = 0; k <= 5; k++) begin
      if (interval == (SINCE_W + 1)'(unsigned'(1) << k)) begin
        period_hit = interval == interval_r;
        period_inc = (POS_W'(unsigned'(LANES)) << FRAC_W) >> k;
      end
    end
  end

  assign overdue  = !i_valid && period_ok_r && hold_ok_r && ({1'b0, since_r} >= period_r - 1'b1);
  assign lost_sum = lost_r + inc_r;

  // lost time is kept modulo two steps, which leaves tau and the parity unchanged
  always_comb begin
    lost_next = lost_sum;
    for (int j = 1; j <= HALF_LANES; j++) begin
      if (lost_sum >= hold_mult_r[2*j]) lost_next = lost_sum - hold_mult_r[2*j];
    end
  end

  // The first vector after a dropout moves tau on by the time that the gap lost
  // beyond the vector period, so the instant grid keeps its phase across the gap.
  assign rejoin = i_valid && coast_r && !held_r && !i_dropout.active;

  always_comb begin
    logic signed [POS_W:0] moved;
    rejoin_tau  = '0;
    rejoin_flip = 1'b0;
    for (int j = 3; j >= 0; j--) begin
      moved = $signed({1'b0, POS_W'(tau_r) + hold_mult_r[j]}) - $signed({1'b0, lost_r});
      if (!moved[POS_W]) begin
        rejoin_tau  = moved[TAU_W-1:0];
        rejoin_flip = j[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r     <= '0;
      interval_r  <= '0;
      period_r    <= '0;
      period_ok_r <= 1'b0;
      inc_r       <= '0;
      lost_r      <= '0;
    end else begin
      if (i_valid) begin
        since_r    <= '0;
        interval_r <= interval;
        lost_r     <= '0;
        if (period_hit) begin
          period_r    <= interval;
          period_ok_r <= 1'b1;
          inc_r       <= period_inc;
        end
      end else begin
        if (since_r != SINCE_MAX) since_r <= since_r + 1'b1;
        if (overdue) lost_r <= lost_next;
      end
    end
  end

  // placement register
  logic clamp_used;

  assign clamp_used = apply ? (clamp_b_r || ((split != 0) && (use_b ? clamp_b_r : clamp_a_r))) :
      (use_b ? clamp_b_r : clamp_a_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tau_r <= '0;
      parity_r <= 1'b0;
      held_r <= 1'b0;
      primed_r <= 1'b0;
      coast_r <= 1'b0;
      o_place_valid <= 1'b0;
      o_switch_done <= 1'b0;
      o_evt <= '0;
      o_count <= '0;
      o_parity <= 1'b0;
      o_strobe_cnt <= '0;
    end else begin
      o_place_valid <= placing;
      o_switch_done <= placing && apply;
      o_evt.clamp   <= placing && !empty && clamp_used;
      if (i_valid) held_r <= 1'b1;
      if (placing) begin
        primed_r <= 1'b1;
        coast_r <= 1'b0;
        o_parity <= parity_r;
        o_strobe_cnt <= o_strobe_cnt + 32'(o_count);
        if (empty) begin
          o_count <= '0;
        end else begin
          o_count <= count;
        end
      end
      if (placing && !empty) begin
        tau_r <= tau_next;
        parity_r <= parity_r ^ count[0];
      end else if (coasting) begin
        tau_r <= coast_tau;
        parity_r <= parity_r ^ coast_count[0];
      end else if (rejoin) begin
        tau_r <= rejoin_tau;
        parity_r <= parity_r ^ rejoin_flip;
      end

      // dropout: the held vector is discarded and a vector arriving now is held
      if (i_dropout.active) begin
        held_r   <= i_valid;
        primed_r <= 1'b0;
        coast_r  <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (placing) begin
      for (int j = 0; j < LANES; j++) begin
        if (!empty && (COUNT_W'(unsigned'(j)) < count)) begin
          o_base[j] <= pos[j][TAU_W-1:FRAC_W];
          o_mu[j]   <= pos[j][FRAC_W-1:FRAC_W-MU_W];
        end else begin
          o_base[j] <= '0;
          o_mu[j]   <= '0;
        end
      end
    end
  end

  // compensator window sum
  logic signed [ INC_W-1:0] increment;
  logic signed [ INC_W-1:0] history_r [WIN];
  logic signed [WSUM_W-1:0] wsum_r;

  assign increment = INC_W'($signed(
      {1'b0, o_place_valid ? o_count : COUNT_W'(0)}
  )) * INC_W'(i_corr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < WIN; k++) history_r[k] <= '0;
      wsum_r <= '0;
    end else begin
      history_r[0] <= increment;
      for (int k = 1; k < WIN; k++) history_r[k] <= history_r[k-1];
      wsum_r <= wsum_r + WSUM_W'(increment) - WSUM_W'(history_r[WIN-1]);
    end
  end

  assign o_wsum = wsum_r;

`ifndef SYNTHESIS
  function automatic logic signed [WSUM_W-1:0] history_sum();
    logic signed [WSUM_W-1:0] total;
    total = '0;
    for (int k = 0; k < WIN; k++) begin
      total = total + WSUM_W'(history_r[k]);
    end
    return total;
  endfunction

  localparam logic signed [WSUM_W-1:0] WSUM_BOUND = WSUM_W'(WIN * LANES) <<< (CORR_W - 1);

  a_wsum_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wsum_r <= WSUM_BOUND) && (wsum_r >= -WSUM_BOUND));

  a_wsum_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wsum_r == history_sum());

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(unsigned'(LANES)));

  a_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      placing && !empty |-> (count != 0) && !beyond[0]);

  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step_a_r.step >= STEP_MIN[STEP_W-1:0]) && (step_a_r.step <= STEP_MAX[STEP_W-1:0]));

  a_done_with_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_switch_done |-> o_place_valid);

  a_no_place_in_dropout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_place_valid |-> !$past(
      i_dropout.active
  ));

  a_discard_in_dropout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dropout.active && !i_valid |=> !held_r && empty && coast_r);

  a_rejoin_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rejoin |-> !placing && !coasting);

  a_coast_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coasting |-> (coast_count != 0) && !coast_beyond[0]);

  a_coast_unsplit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coasting && !i_dropout.active |-> (coast_tau == tau_next) && (coast_count == count));

  a_withdrawn_not_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) withdraw |-> !(placing && apply));

  a_request_after_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      switch_r && !switch_last_r |-> (switch_state_r == SW_IDLE));

  a_place_follows_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_place_valid |-> $past(i_valid));
`endif

endmodule
