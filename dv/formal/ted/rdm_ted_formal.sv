module rdm_ted_formal
  import rdm_pkg::*;
#(
    parameter  int LANES   = TM_LANES,
    localparam int BASE_W  = $clog2(LANES),
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input ted_cfg_t                        i_cfg,
    input logic                            i_hold,
    input dropout_t                        i_dropout,
    input logic                            i_valid,
    input logic        [      COUNT_W-1:0] i_count,
    input logic                            i_parity,
    input sym_t        [        LANES-1:0] i_pts,
    input logic signed [CORR_W+BASE_W+5:0] i_wsum
);

  localparam int ACC_W = 50;
  localparam int INT_FRAC = 16;
  localparam int WSUM_W = CORR_W + BASE_W + 6;
  localparam int EXACT_W = 128;

  localparam logic signed [EXACT_W-1:0] ACC_MAX = (EXACT_W'(1) <<< (ACC_W - 1)) - 1;
  localparam logic signed [EXACT_W-1:0] ACC_MIN = -(EXACT_W'(1) <<< (ACC_W - 1));
  localparam logic signed [EXACT_W-1:0] CORR_MAX = (EXACT_W'(1) <<< (CORR_W - 1)) - 1;
  localparam logic signed [EXACT_W-1:0] CORR_MIN = -(EXACT_W'(1) <<< (CORR_W - 1));

  logic signed [CORR_W-1:0] corr;
  ted_stat_t                stat;
  ted_evt_t                 evt;

  rdm_ted #(
      .LANES(LANES)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_hold   (i_hold),
      .i_dropout(i_dropout),
      .i_valid  (i_valid),
      .i_count  (i_count),
      .i_parity (i_parity),
      .i_pts    (i_pts),
      .i_wsum   (i_wsum),
      .o_corr   (corr),
      .o_stat   (stat),
      .o_evt    (evt)
  );

  function automatic logic signed [EXACT_W-1:0] limit(input logic signed [EXACT_W-1:0] value,
                                                      input logic signed [EXACT_W-1:0] low,
                                                      input logic signed [EXACT_W-1:0] high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // gains applied in full precision: the products scaled by 2^32 and divided by 2^exp
  logic signed [EXACT_W-1:0] ki_exact;
  logic signed [EXACT_W-1:0] kp_exact;

  assign ki_exact = (EXACT_W'(u_dut.ki_prod6_r) <<< 32) >>> i_cfg.ki_exp;
  assign kp_exact = (EXACT_W'(u_dut.kp_prod6_r) <<< 32) >>> (7'(i_cfg.kp_exp) + u_dut.KP_SHIFT_ADD);

  // integrator and correction in full precision
  logic signed [EXACT_W-1:0] integ_exact;
  logic signed [EXACT_W-1:0] comp_exact;
  logic signed [EXACT_W-1:0] corr_exact;

  assign integ_exact = EXACT_W'(u_dut.integ_r) + EXACT_W'(u_dut.integ_step7_r.value);

  always_comb begin
    comp_exact = '0;
    for (int d = 0; d < 3; d++) begin
      if (i_cfg.comp_sd[5*d+:4] != '0) begin
        if (i_cfg.comp_sd[5*d+4]) begin
          comp_exact = comp_exact - (EXACT_W'(i_wsum) >>> i_cfg.comp_sd[5*d+:4]);
        end else begin
          comp_exact = comp_exact + (EXACT_W'(i_wsum) >>> i_cfg.comp_sd[5*d+:4]);
        end
      end
    end
    corr_exact = ((EXACT_W'(u_dut.prop_r) + EXACT_W'(u_dut.integ_r)) >>> INT_FRAC) - comp_exact;
  end

  logic                      init_r = 1'b1;
  logic                      gain_r;
  logic                      run_r;
  logic                      integ_r;
  logic                      hold_r;
  logic signed [EXACT_W-1:0] ki_expect_r;
  logic signed [EXACT_W-1:0] kp_expect_r;
  logic signed [EXACT_W-1:0] integ_expect_r;
  logic signed [  ACC_W-1:0] integ_before_r;
  logic signed [EXACT_W-1:0] corr_expect_r;
  logic                      corr_over_r;
  logic                      integ_over_r;

  always_ff @(posedge i_clk) begin
    init_r         <= 1'b0;
    gain_r         <= 1'b1;
    run_r          <= i_rst_n;
    integ_r        <= i_rst_n && !i_cfg.clear && u_dut.update;
    hold_r         <= i_rst_n && !i_cfg.clear && u_dut.valid7_r && u_dut.hold;
    ki_expect_r    <= limit(ki_exact, ACC_MIN, ACC_MAX);
    kp_expect_r    <= limit(kp_exact, ACC_MIN, ACC_MAX);
    integ_expect_r <= limit(integ_exact, ACC_MIN, ACC_MAX);
    integ_before_r <= u_dut.integ_r;
    integ_over_r   <= integ_exact != limit(integ_exact, ACC_MIN, ACC_MAX);
    corr_expect_r  <= limit(corr_exact, CORR_MIN, CORR_MAX);
    corr_over_r    <= corr_exact != limit(corr_exact, CORR_MIN, CORR_MAX);
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_dropout.start) assume (i_dropout.active);
    assume (!i_cfg.comp_sd[15]);
    if (!init_r && i_rst_n) begin
      // gains, integrator and correction saturate and never wrap
      if (gain_r) assert (EXACT_W'(u_dut.integ_step7_r.value) == ki_expect_r);
      if (gain_r) assert (EXACT_W'(u_dut.prop7_r.value) == kp_expect_r);
      if (integ_r) assert (EXACT_W'(u_dut.integ_r) == integ_expect_r);
      if (hold_r) assert (u_dut.integ_r == integ_before_r);
      if (run_r) assert (EXACT_W'(corr) == corr_expect_r);

      // every saturation of the correction or the integrator is counted
      if (run_r && corr_over_r) assert (evt.int_sat);
      if (integ_r && integ_over_r) assert (evt.int_sat);
    end
  end
`else
  a_gain_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
    EXACT_W'(u_dut.integ_step7_r.value) == ki_expect_r
        && EXACT_W'(u_dut.prop7_r.value) == kp_expect_r);

  a_integ_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
    integ_r |-> EXACT_W'(u_dut.integ_r) == integ_expect_r);

  a_integ_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
    hold_r |-> u_dut.integ_r == integ_before_r);

  a_corr_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
    run_r |-> EXACT_W'(corr) == corr_expect_r);

  a_sat_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
    (run_r && corr_over_r) || (integ_r && integ_over_r) |-> evt.int_sat);
`endif

endmodule
