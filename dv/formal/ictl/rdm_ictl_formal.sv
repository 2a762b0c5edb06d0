module rdm_ictl_formal
  import rdm_pkg::*;
#(
    parameter  int LANES   = TM_LANES,
    localparam int BASE_W  = $clog2(LANES),
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input ictl_cfg_t                i_cfg,
    input logic                     i_valid,
    input dropout_t                 i_dropout,
    input logic signed [CORR_W-1:0] i_corr,
    input logic                     i_switch,
    input logic        [STEP_W-1:0] i_switch_step,
    input logic        [      31:0] i_switch_strobe
);

  localparam int TAU_W = BASE_W + FRAC_W;
  localparam int NEXT_W = BASE_W + 2 + FRAC_W;
  localparam int SUM_W = STEP_W + 2;
  localparam int WIN = LOOP_DELAY - 2;
  localparam int WSUM_W = CORR_W + BASE_W + 6;
  localparam logic signed [SUM_W-1:0] STEP_LOW = SUM_W'(1) <<< FRAC_W;
  localparam logic signed [SUM_W-1:0] STEP_HIGH = SUM_W'(5) <<< (FRAC_W - 1);
  localparam logic [NEXT_W-1:0] WINDOW = NEXT_W'(LANES) << FRAC_W;
  localparam logic signed [WSUM_W-1:0] INC_BOUND = WSUM_W'(LANES) <<< (CORR_W - 1);
  localparam logic signed [WSUM_W-1:0] WSUM_BOUND = WSUM_W'(WIN * LANES) <<< (CORR_W - 1);

  logic                                  switch_done;
  logic                                  place_valid;
  logic        [ COUNT_W-1:0]            count;
  logic                                  parity;
  logic        [   LANES-1:0][BASE_W-1:0] base;
  logic        [   LANES-1:0][  MU_W-1:0] mu;
  logic        [        31:0]            strobe_cnt;
  logic signed [  WSUM_W-1:0]            wsum;
  ictl_evt_t                             evt;

  rdm_ictl #(
      .LANES(LANES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_valid        (i_valid),
      .i_dropout      (i_dropout),
      .i_corr         (i_corr),
      .i_switch       (i_switch),
      .i_switch_step  (i_switch_step),
      .i_switch_strobe(i_switch_strobe),
      .o_switch_done  (switch_done),
      .o_place_valid  (place_valid),
      .o_count        (count),
      .o_parity       (parity),
      .o_base         (base),
      .o_mu           (mu),
      .o_strobe_cnt   (strobe_cnt),
      .o_wsum         (wsum),
      .o_evt          (evt)
  );

  function automatic logic [STEP_W-1:0] clamp(input logic [STEP_W-1:0] step,
                                              input logic signed [CORR_W-1:0] corr);
    logic signed [SUM_W-1:0] sum;
    sum = $signed({2'b00, step}) + SUM_W'(corr);
    if (sum < STEP_LOW) return STEP_LOW[STEP_W-1:0];
    if (sum > STEP_HIGH) return STEP_HIGH[STEP_W-1:0];
    return sum[STEP_W-1:0];
  endfunction

  // reference step pipeline, written from the unit chapter
  logic              init_r = 1'b1;
  logic [       1:0] settle_r = '0;
  logic              override_r;
  logic [STEP_W-1:0] active_r;
  logic [STEP_W-1:0] cfg_prev_r;
  logic [STEP_W-1:0] step_a1_r;
  logic [STEP_W-1:0] step_a2_r;
  logic [STEP_W-1:0] step_b1_r;
  logic [STEP_W-1:0] step_b2_r;
  logic [       1:0] post_r;
  logic [STEP_W-1:0] step_a;
  logic              placing;
  logic              filled;
  logic              apply;

  assign step_a  = override_r ? active_r : i_cfg.step;
  assign placing = u_dut.placing && !u_dut.empty;
  assign apply   = u_dut.placing && u_dut.apply;
  assign filled  = settle_r == 2'd3;

  always_ff @(posedge i_clk) begin
    init_r     <= 1'b0;
    settle_r   <= (settle_r == 2'd3) ? settle_r : settle_r + 1'b1;
    step_a1_r  <= clamp(step_a, i_corr);
    step_b1_r  <= clamp(u_dut.switch_step_r, i_corr);
    step_a2_r  <= step_a1_r;
    step_b2_r  <= step_b1_r;
    cfg_prev_r <= i_cfg.step;
    if (apply) active_r <= u_dut.switch_step_r;
    if (!i_rst_n) begin
      override_r <= 1'b0;
      post_r     <= '0;
    end else begin
      if (i_cfg.step != cfg_prev_r) override_r <= 1'b0;
      if (apply) override_r <= 1'b1;
      post_r <= {post_r[0], apply};
    end
  end

  // One-sample-at-a-time NCO: an instant falls in sample k when the next position lies
  // below k + 1. The position of instant n is the start plus n steps, where every step
  // after the split instant is the new one.
  logic [ NEXT_W-1:0]             next_r;
  logic [ NEXT_W-1:0]             next_end;
  logic [STEP_W-1:0]              step_old;
  logic [  LANES:0][ NEXT_W-1:0]  old_steps;
  logic [  LANES:0][ NEXT_W-1:0]  new_steps;
  logic [ COUNT_W-1:0]            nco_count;
  logic [   LANES-1:0][BASE_W-1:0] nco_base;
  logic [   LANES-1:0][  MU_W-1:0] nco_mu;

  assign step_old = (post_r != '0) ? step_b2_r : step_a2_r;

  // a coast never switches
  logic [COUNT_W-1:0] split;

  assign split = u_dut.coasting ? COUNT_W'(LANES) : u_dut.split;

  always_comb begin
    for (int n = 0; n <= LANES; n++) begin
      old_steps[n] = NEXT_W'(step_old) * NEXT_W'(n);
      new_steps[n] = NEXT_W'(step_b2_r) * NEXT_W'(n);
    end
  end

  function automatic logic [NEXT_W-1:0] instant(input logic [COUNT_W-1:0] n,
                                                input logic [COUNT_W-1:0] split);
    if (n <= split) return next_r + old_steps[n];
    return next_r + old_steps[split] + new_steps[n-split];
  endfunction

  always_comb begin
    logic [NEXT_W-1:0] position;
    nco_count = '0;
    nco_base  = '0;
    nco_mu    = '0;
    for (int k = 0; k < LANES; k++) begin
      position = instant(nco_count, split);
      if (position < (NEXT_W'(k + 1) << FRAC_W)) begin
        nco_base[nco_count] = BASE_W'(k);
        nco_mu[nco_count]   = position[FRAC_W-1-:MU_W];
        nco_count           = nco_count + 1'b1;
      end
    end
    next_end = instant(nco_count, split) - WINDOW;
  end

  logic                          ref_valid_r;
  logic [COUNT_W-1:0]            ref_count_r;
  logic [  LANES-1:0][BASE_W-1:0] ref_base_r;
  logic [  LANES-1:0][  MU_W-1:0] ref_mu_r;

  // After a dropout the first vector moves the position on by the lost time, the least
  // number of hold steps (0 to 3) that keeps it non-negative.
  logic [NEXT_W-1:0] rejoin_next;

  always_comb begin
    logic signed [NEXT_W+1:0] moved;
    rejoin_next = '0;
    for (int j = 3; j >= 0; j--) begin
      moved = $signed({2'b00, next_r}) + $signed({2'b00, NEXT_W'(u_dut.hold_mult_r[1]) * NEXT_W'(j)})
          - $signed({2'b00, NEXT_W'(u_dut.lost_r)});
      if (moved >= 0) rejoin_next = moved[NEXT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r      <= '0;
      ref_valid_r <= 1'b0;
    end else begin
      ref_valid_r <= placing;
      // a discarded or empty vector after a dropout coasts like a placement
      if (placing || u_dut.coasting) next_r <= next_end;
      else if (u_dut.rejoin) next_r <= rejoin_next;
    end
    if (placing) begin
      ref_count_r <= nco_count;
      ref_base_r  <= nco_base;
      ref_mu_r    <= nco_mu;
    end
  end

  // Prefix sums of the increment history, each one add from the one before, so that the
  // window sum is proved by local steps instead of one reassociation over the window.
  logic signed [WSUM_W-1:0] prefix_r[WIN+1];
  logic signed [WSUM_W-1:0] increment;

  assign increment = WSUM_W'(u_dut.increment);

  always_ff @(posedge i_clk) begin
    prefix_r[0] <= '0;
    for (int m = 1; m <= WIN; m++) begin
      if (!i_rst_n) begin
        prefix_r[m] <= '0;
      end else begin
        prefix_r[m] <= increment + prefix_r[m-1];
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!filled) assume (!i_rst_n);
    if (i_dropout.start) assume (i_dropout.active);
  end

`ifdef FORMAL_WSUM
  // proved by the placement tasks
  always_comb begin
    if (i_rst_n && filled) assume (count <= COUNT_W'(LANES));
  end
`endif

`ifndef FORMAL_WSUM
  always_comb begin
    if (i_rst_n && filled) begin
      // step pipeline and switch state equal to the reference
      assert (u_dut.step_a_r.step == step_a1_r);
      assert (u_dut.step_b_r.step == step_b1_r);
      assert (u_dut.override_r == override_r);
      assert (!override_r || u_dut.active_step_r == active_r);
      assert (u_dut.cfg_step_r == cfg_prev_r);
      assert (count <= COUNT_W'(LANES));
      assert (u_dut.post_r == post_r);
      for (int j = 0; j <= LANES; j++) begin
        assert (u_dut.mult_a_r[j] == NEXT_W'(step_a2_r) * NEXT_W'(j));
        assert (u_dut.mult_b_r[j] == NEXT_W'(step_b2_r) * NEXT_W'(j));
      end

      // NCO position equal to tau, so every base point lies in the window
      assert (NEXT_W'(u_dut.tau_r) == next_r);
      if (placing) assert (u_dut.count == nco_count);
      if (u_dut.coasting) assert (u_dut.coast_count == nco_count);
      if (placing) assert (next_end < WINDOW);
      for (int j = 0; j < LANES; j++) begin
        if (placing && j < nco_count) assert (!u_dut.beyond[j]);
      end

      // placed instants equal to the NCO instants
      if (place_valid && ref_valid_r) assert (count == ref_count_r);
      for (int j = 0; j < LANES; j++) begin
        if (place_valid && ref_valid_r && j < ref_count_r) assert (base[j] == ref_base_r[j]);
        if (place_valid && ref_valid_r && j < ref_count_r) assert (mu[j] == ref_mu_r[j]);
      end

      // the switch lands on the requested instant
      if (u_dut.switch_state_r == 2'd2 || u_dut.switch_state_r == 2'd3) begin
        assert (u_dut.dist_r == $signed(u_dut.switch_target_r - strobe_cnt - 32'(count)));
      end
    end
  end
`else
  always_comb begin
    if (i_rst_n && filled) begin
      // window sum equal to the increments in the window, inside its bound
      assert (increment <= INC_BOUND && increment >= -INC_BOUND);
      assert (prefix_r[0] == '0);
      for (int m = 1; m <= WIN; m++) begin
        assert (prefix_r[m] == prefix_r[m-1] + WSUM_W'(u_dut.history_r[m-1]));
        assert (prefix_r[m] <= WSUM_W'(m) * INC_BOUND && prefix_r[m] >= -WSUM_W'(m) * INC_BOUND);
      end
      assert (wsum == prefix_r[WIN]);
      assert (wsum <= WSUM_BOUND && wsum >= -WSUM_BOUND);
    end
  end
`endif
`else
  a_tau_nco :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !filled)
    NEXT_W'(u_dut.tau_r) == next_r);

  a_count_nco :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !filled)
    place_valid && ref_valid_r |-> count == ref_count_r);

  a_tau_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !filled)
    placing |-> next_end < WINDOW);

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    a_base_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !filled)
      placing && j < nco_count |-> !u_dut.beyond[j]);

    a_base_nco :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !filled)
      place_valid && ref_valid_r && j < ref_count_r |-> base[j] == ref_base_r[j]
          && mu[j] == ref_mu_r[j]);
  end

  a_switch_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !filled)
    u_dut.switch_state_r == 2'd2 || u_dut.switch_state_r == 2'd3 |->
        u_dut.dist_r == $signed(u_dut.switch_target_r - strobe_cnt - 32'(count)));

  a_wsum_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !filled) wsum == prefix_r[WIN]);

  a_wsum_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !filled)
    wsum <= WSUM_BOUND && wsum >= -WSUM_BOUND);
`endif

endmodule
