module rdm_mfilt
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  mfilt_cfg_t               i_cfg,
    input  logic                     i_valid,
    input  cplx_t       [ LANES-1:0] i_vec,
    input  logic        [FREQ_W-1:0] i_freq,
    output logic                     o_valid,
    output cplx_t       [ LANES-1:0] o_vec,
    output logic        [FREQ_W-1:0] o_freq,
    output mfilt_stat_t              o_stat,
    output logic                     o_fade,
    output logic                     o_fade_hold,
    output logic                     o_loud,
    output logic                     o_low,
    output mfilt_evt_t               o_evt
);

  localparam int HIST = MFILT_TAPS - 1;
  localparam int WINDOW = HIST + LANES;
  localparam int STAGES = 10;
  localparam int TREE_LAT = $clog2(MFILT_COEFS);
  localparam int PAIR_W = SMP_W + 1;
  localparam int PROD_W = MFILT_COEF_MAX_W + PAIR_W;
  localparam int SUM_W = PROD_W + TREE_LAT;
  localparam int MID_W = 16;
  localparam int MID_SHIFT = 13;
  localparam int MID_WIDE_W = SUM_W - MID_SHIFT;
  localparam int GAIN_PROD_W = MID_W + EST_W + 1;
  localparam int GAIN_SHIFT = 14;
  localparam int SCALED_W = GAIN_PROD_W - GAIN_SHIFT;
  localparam logic signed [SUM_W-1:0] MID_ROUND = SUM_W'(2 ** (MID_SHIFT - 1));
  localparam logic signed [GAIN_PROD_W-1:0] GAIN_ROUND = GAIN_PROD_W'(2 ** (GAIN_SHIFT - 1));
  localparam logic signed [MID_WIDE_W-1:0] MID_MAX = MID_WIDE_W'(2 ** (MID_W - 1) - 1);
  localparam logic signed [MID_WIDE_W-1:0] MID_MIN = -MID_WIDE_W'(2 ** (MID_W - 1));
  localparam logic signed [SCALED_W-1:0] SMP_MAX = SCALED_W'(2 ** (SMP_W - 1) - 1);
  localparam logic signed [SCALED_W-1:0] SMP_MIN = -SCALED_W'(2 ** (SMP_W - 1));

  function automatic logic signed [MID_W-1:0] clamp_mid(input logic signed [MID_WIDE_W-1:0] value);
    if (value > MID_MAX) return MID_W'(MID_MAX);
    if (value < MID_MIN) return MID_W'(MID_MIN);
    return MID_W'(value);
  endfunction

  function automatic logic clamps_mid(input logic signed [MID_WIDE_W-1:0] value);
    return value > MID_MAX || value < MID_MIN;
  endfunction

  function automatic logic signed [SMP_W-1:0] clamp_smp(input logic signed [SCALED_W-1:0] value);
    if (value > SMP_MAX) return SMP_W'(SMP_MAX);
    if (value < SMP_MIN) return SMP_W'(SMP_MIN);
    return SMP_W'(value);
  endfunction

  function automatic logic clamps_smp(input logic signed [SCALED_W-1:0] value);
    return value > SMP_MAX || value < SMP_MIN;
  endfunction

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // history across vectors
  cplx_t            hist_r      [  HIST];
  logic  [HIST-1:0] hist_full_r;
  cplx_t            window      [WINDOW];

  always_comb begin
    for (int j = 0; j < HIST; j++) window[j] = hist_full_r[j] ? hist_r[j] : '0;
    for (int l = 0; l < LANES; l++) window[HIST+l] = i_vec[l];
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int j = 0; j < HIST; j++) hist_r[j] <= window[j+LANES];
    end
  end

  // samples from before the first vector after reset read as zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_full_r <= '0;
    end else if (i_valid) begin
      hist_full_r <= {{LANES{1'b1}}, hist_full_r[HIST-1:LANES]};
    end
  end

  // stages 1 to 7 per lane, kept in their own module so that synthesis can take one lane at a time
  logic signed [SUM_W-1:0] sum_re    [LANES];
  logic signed [SUM_W-1:0] sum_im    [LANES];
  logic        [LANES-1:0] sum_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    cplx_t [MFILT_TAPS-1:0] taps;

    for (genvar j = 0; j < MFILT_TAPS; j++) begin : g_tap
      assign taps[j] = window[l+j];
    end

    rdm_mfilt_lane u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_coef      (i_cfg.coef),
        .i_taps      (taps),
        .i_prod_valid(valid_r[1]),
        .o_valid     (sum_valid[l]),
        .o_sum_re    (sum_re[l]),
        .o_sum_im    (sum_im[l])
    );
  end

  // stage 8: filter output narrowing
  logic signed [MID_W-1:0] mid_re_8_r   [LANES];
  logic signed [MID_W-1:0] mid_im_8_r   [LANES];
  logic        [LANES-1:0] mid_flag_8_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [SUM_W-1:0] rounded_re;
      logic signed [SUM_W-1:0] rounded_im;
      logic signed [MID_WIDE_W-1:0] wide_re;
      logic signed [MID_WIDE_W-1:0] wide_im;
      rounded_re = sum_re[l] + MID_ROUND;
      rounded_im = sum_im[l] + MID_ROUND;
      wide_re = MID_WIDE_W'(rounded_re >>> MID_SHIFT);
      wide_im = MID_WIDE_W'(rounded_im >>> MID_SHIFT);
      mid_re_8_r[l]   <= clamp_mid(wide_re);
      mid_im_8_r[l]   <= clamp_mid(wide_im);
      mid_flag_8_r[l] <= clamps_mid(wide_re) || clamps_mid(wide_im);
    end
  end

  // stage 9: in-band gain
  logic        [      EST_W-1:0] gain;
  logic signed [GAIN_PROD_W-1:0] gain_factor;
  logic signed [GAIN_PROD_W-1:0] gain_re_9_r [LANES];
  logic signed [GAIN_PROD_W-1:0] gain_im_9_r [LANES];

  assign gain_factor = $signed(GAIN_PROD_W'(gain));

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      gain_re_9_r[l] <= GAIN_PROD_W'(mid_re_8_r[l]) * gain_factor + GAIN_ROUND;
      gain_im_9_r[l] <= GAIN_PROD_W'(mid_im_8_r[l]) * gain_factor + GAIN_ROUND;
    end
  end

  // stage 10: output narrowing
  cplx_t [LANES-1:0] out_10_r;
  logic  [LANES-1:0] out_flag_10_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [SCALED_W-1:0] scaled_re;
      logic signed [SCALED_W-1:0] scaled_im;
      scaled_re = SCALED_W'(gain_re_9_r[l] >>> GAIN_SHIFT);
      scaled_im = SCALED_W'(gain_im_9_r[l] >>> GAIN_SHIFT);
      out_10_r[l].re   <= clamp_smp(scaled_re);
      out_10_r[l].im   <= clamp_smp(scaled_im);
      out_flag_10_r[l] <= clamps_smp(scaled_re) || clamps_smp(scaled_im);
    end
  end

  // frequency tag
  logic [FREQ_W-1:0] tag_r[STAGES];

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_freq;
    for (int s = 1; s < STAGES; s++) tag_r[s] <= tag_r[s-1];
  end

  // event counts
  evt_cnt_t mid_count_r;
  evt_cnt_t out_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_count_r <= '0;
      out_count_r <= '0;
    end else begin
      mid_count_r <= evt_cnt_t'($countones(mid_flag_8_r & {LANES{valid_r[7]}}));
      out_count_r <= evt_cnt_t'($countones(out_flag_10_r & {LANES{valid_r[9]}}));
    end
  end

  // in-band gain loop
  logic loop_sat;
  // The in-band stage has no DC loop, so the end of its hold is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic hold_end;
  /* verilator lint_on UNUSEDSIGNAL */

  rdm_front_agc #(
      .LANES(LANES)
  ) u_agc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_override(i_cfg.agc_override),
      .i_freeze  (i_cfg.agc_freeze),
      .i_load    (i_cfg.agc_gain),
      .i_shift   (i_cfg.agc_shift),
      .i_target  (i_cfg.agc_target),
      .i_valid   (valid_r[STAGES-1]),
      .i_vec     (out_10_r),
      .o_gain    (gain),
      .o_fade    (o_fade),
      .o_loud    (o_loud),
      .o_low     (o_low),
      .o_hold_end(hold_end),
      .o_sat     (loop_sat)
  );

  // a gain set or frozen by software is no reference for the level
  assign o_fade_hold = o_fade && !i_cfg.agc_override && !i_cfg.agc_freeze;

  assign o_valid = valid_r[STAGES-1];
  assign o_vec = out_10_r;
  assign o_freq = tag_r[STAGES-1];

  assign o_stat.gain = gain;

  assign o_evt.out_sat = mid_count_r;
  assign o_evt.gain_sat = out_count_r;
  assign o_evt.loop_sat = loop_sat;

`ifndef SYNTHESIS
  initial begin
    assert (HIST % LANES == 0)
    else $fatal(1, "rdm_mfilt history must hold whole vectors");
  end

  property p_tree_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) sum_valid == {LANES{valid_r[6]}};
  endproperty
  a_tree_aligned :
  assert property (p_tree_aligned);

  // the lanes read each coefficient at its own tap's width
  function automatic logic coef_in_range(input logic [MFILT_COEFS-1:0][COEF_W-1:0] coef);
    for (int k = 0; k < MFILT_COEFS; k++) begin
      if (!mfilt_coef_fits(coef[k], MFILT_COEF_W[k])) return 1'b0;
    end
    return 1'b1;
  endfunction

  property p_coef_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) coef_in_range(
        i_cfg.coef
    );
  endproperty
  a_coef_in_range :
  assert property (p_coef_in_range);

  property p_counts_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
      mid_count_r <= evt_cnt_t'(LANES) && out_count_r <= evt_cnt_t'(LANES);
  endproperty
  a_counts_bounded :
  assert property (p_counts_bounded);

  property p_output_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
        o_vec
    ) && !$isunknown(
        o_freq
    );
  endproperty
  a_output_known :
  assert property (p_output_known);
`endif

endmodule
