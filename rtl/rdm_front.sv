module rdm_front
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  front_cfg_t              i_cfg,
    input  logic                    i_restart,
    input  logic                    i_valid,
    input  cplx_t       [LANES-1:0] i_vec,
    output logic                    o_valid,
    output cplx_t       [LANES-1:0] o_vec,
    output front_stat_t             o_stat,
    output front_evt_t              o_evt,
    output logic                    o_loud
);

  localparam int LOG_LANES = $clog2(LANES);
  localparam int MID_W = 16;
  localparam int MID_SHIFT = MID_W - SMP_W;
  localparam int WIDE_W = MID_W + 3;
  localparam int IQ_PROD_W = 2 * MID_W;
  localparam int IQ_SUM_W = IQ_PROD_W + 1;
  localparam int IQ_FRAC = 15;
  localparam int AGC_PROD_W = MID_W + EST_W + 1;
  localparam int AGC_FRAC = 16;
  localparam int SCALED_W = AGC_PROD_W - AGC_FRAC;
  localparam int ABS_W = MID_W + 1;
  localparam int CROSS_W = ABS_W + 1;
  localparam evt_cnt_t LANE_COUNT = evt_cnt_t'(LANES);
  localparam int DC_STAT_W = MID_W + LOG_LANES;
  localparam int IQ_STAT_W = ABS_W + LOG_LANES;
  localparam int CROSS_STAT_W = CROSS_W + LOG_LANES;
  localparam int MEAN_W = 12;
  localparam int MEAN_SHIFT = MEAN_W + LOG_LANES;
  localparam int MEAN_SUM_W = DC_STAT_W + MEAN_W + 1;
  localparam logic signed [MEAN_SUM_W-1:0] MEAN_ROUND = MEAN_SUM_W'(2 ** (MEAN_SHIFT - 1));
  localparam logic signed [IQ_SUM_W-1:0] IQ_ROUND = IQ_SUM_W'(2 ** (IQ_FRAC - 1));
  localparam logic signed [AGC_PROD_W-1:0] AGC_ROUND = AGC_PROD_W'(2 ** (AGC_FRAC - 1));
  localparam logic signed [WIDE_W-1:0] MID_MAX = WIDE_W'(2 ** (MID_W - 1) - 1);
  localparam logic signed [WIDE_W-1:0] MID_MIN = -WIDE_W'(2 ** (MID_W - 1));
  localparam logic signed [SCALED_W-1:0] SMP_MAX = SCALED_W'(2 ** (SMP_W - 1) - 1);
  localparam logic signed [SCALED_W-1:0] SMP_MIN = -SCALED_W'(2 ** (SMP_W - 1));

  function automatic logic signed [MID_W-1:0] clamp_mid(input logic signed [WIDE_W-1:0] value);
    if (value > MID_MAX) return MID_W'(MID_MAX);
    if (value < MID_MIN) return MID_W'(MID_MIN);
    return MID_W'(value);
  endfunction

  function automatic logic clamps_mid(input logic signed [WIDE_W-1:0] value);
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

  // loop estimates
  logic signed [EST_W-1:0] dc_re;
  logic signed [EST_W-1:0] dc_im;
  logic signed [EST_W-1:0] iq_gain;
  logic signed [EST_W-1:0] iq_phase;
  logic        [EST_W-1:0] agc_gain;

  // stage 1: dc removal
  logic                    valid_1_r;
  logic signed [MID_W-1:0] u_re_1_r    [LANES];
  logic signed [MID_W-1:0] u_im_1_r    [LANES];
  logic        [LANES-1:0] dc_flag_1_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [WIDE_W-1:0] diff_re;
      logic signed [WIDE_W-1:0] diff_im;
      diff_re = (WIDE_W'(i_vec[l].re) <<< MID_SHIFT) - WIDE_W'(dc_re);
      diff_im = (WIDE_W'(i_vec[l].im) <<< MID_SHIFT) - WIDE_W'(dc_im);
      u_re_1_r[l] <= clamp_mid(diff_re);
      u_im_1_r[l] <= clamp_mid(diff_im);
      dc_flag_1_r[l] <= clamps_mid(diff_re) || clamps_mid(diff_im);
    end
  end

  // stage 2: iq products
  logic                        valid_2_r;
  logic signed [    MID_W-1:0] u_re_2_r      [LANES];
  logic signed [    MID_W-1:0] u_im_2_r      [LANES];
  logic signed [IQ_PROD_W-1:0] gain_prod_2_r [LANES];
  logic signed [IQ_PROD_W-1:0] phase_prod_2_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      u_re_2_r[l]       <= u_re_1_r[l];
      u_im_2_r[l]       <= u_im_1_r[l];
      gain_prod_2_r[l]  <= IQ_PROD_W'(u_im_1_r[l]) * IQ_PROD_W'(iq_gain);
      phase_prod_2_r[l] <= IQ_PROD_W'(u_re_1_r[l]) * IQ_PROD_W'(iq_phase);
    end
  end

  // stage 3: iq correction sum
  logic                       valid_3_r;
  logic signed [   MID_W-1:0] u_re_3_r  [LANES];
  logic signed [   MID_W-1:0] u_im_3_r  [LANES];
  logic signed [IQ_SUM_W-1:0] iq_sum_3_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      u_re_3_r[l]   <= u_re_2_r[l];
      u_im_3_r[l]   <= u_im_2_r[l];
      iq_sum_3_r[l] <= IQ_SUM_W'(gain_prod_2_r[l]) + IQ_SUM_W'(phase_prod_2_r[l]) + IQ_ROUND;
    end
  end

  // stage 4: corrected q rail
  logic                    valid_4_r;
  logic signed [MID_W-1:0] v_re_4_r    [LANES];
  logic signed [MID_W-1:0] v_im_4_r    [LANES];
  logic        [LANES-1:0] iq_flag_4_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [WIDE_W-1:0] corrected;
      corrected = WIDE_W'(u_im_3_r[l]) + WIDE_W'(iq_sum_3_r[l] >>> IQ_FRAC);
      v_re_4_r[l] <= u_re_3_r[l];
      v_im_4_r[l] <= clamp_mid(corrected);
      iq_flag_4_r[l] <= clamps_mid(corrected);
    end
  end

  // stage 5: agc products and iq statistics
  logic                         valid_5_r;
  logic signed [AGC_PROD_W-1:0] agc_re_5_r    [LANES];
  logic signed [AGC_PROD_W-1:0] agc_im_5_r    [LANES];
  logic signed [     ABS_W-1:0] gain_stat_5_r [LANES];
  logic signed [   CROSS_W-1:0] phase_stat_5_r[LANES];
  logic signed [AGC_PROD_W-1:0] agc_factor;

  assign agc_factor = $signed(AGC_PROD_W'(agc_gain));

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [ABS_W-1:0] wide_re;
      logic signed [ABS_W-1:0] wide_im;
      logic signed [ABS_W-1:0] abs_re;
      logic signed [ABS_W-1:0] abs_im;
      wide_re = ABS_W'(v_re_4_r[l]);
      wide_im = ABS_W'(v_im_4_r[l]);
      abs_re  = wide_re < 0 ? -wide_re : wide_re;
      abs_im  = wide_im < 0 ? -wide_im : wide_im;
      agc_re_5_r[l] <= AGC_PROD_W'(v_re_4_r[l]) * agc_factor + AGC_ROUND;
      agc_im_5_r[l] <= AGC_PROD_W'(v_im_4_r[l]) * agc_factor + AGC_ROUND;
      gain_stat_5_r[l] <= abs_re - abs_im;
      // both sign-data cross terms are summed, because one alone is biased by the
      // carrier phase of a psk or apsk signal and drags the phase estimate away
      phase_stat_5_r[l] <= CROSS_W'(wide_re < 0 ? wide_im : -wide_im) +
          CROSS_W'(wide_im < 0 ? wide_re : -wide_re);
    end
  end

  // stage 6: output narrowing
  logic              valid_6_r;
  cplx_t [LANES-1:0] out_6_r;
  logic  [LANES-1:0] agc_flag_6_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [SCALED_W-1:0] scaled_re;
      logic signed [SCALED_W-1:0] scaled_im;
      scaled_re = SCALED_W'(agc_re_5_r[l] >>> AGC_FRAC);
      scaled_im = SCALED_W'(agc_im_5_r[l] >>> AGC_FRAC);
      out_6_r[l].re   <= clamp_smp(scaled_re);
      out_6_r[l].im   <= clamp_smp(scaled_im);
      agc_flag_6_r[l] <= clamps_smp(scaled_re) || clamps_smp(scaled_im);
    end
  end

  // valid pipeline and event counts
  evt_cnt_t dc_count_r;
  evt_cnt_t iq_count_r;
  evt_cnt_t agc_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r   <= 1'b0;
      valid_2_r   <= 1'b0;
      valid_3_r   <= 1'b0;
      valid_4_r   <= 1'b0;
      valid_5_r   <= 1'b0;
      valid_6_r   <= 1'b0;
      dc_count_r  <= '0;
      iq_count_r  <= '0;
      agc_count_r <= '0;
    end else begin
      valid_1_r   <= i_valid;
      valid_2_r   <= valid_1_r;
      valid_3_r   <= valid_2_r;
      valid_4_r   <= valid_3_r;
      valid_5_r   <= valid_4_r;
      valid_6_r   <= valid_5_r;
      dc_count_r  <= evt_cnt_t'($countones(dc_flag_1_r & {LANES{valid_1_r}}));
      iq_count_r  <= evt_cnt_t'($countones(iq_flag_4_r & {LANES{valid_4_r}}));
      agc_count_r <= evt_cnt_t'($countones(agc_flag_6_r & {LANES{valid_6_r}}));
    end
  end

  // loop shifts and fade hold
  logic       dc_stat_valid;
  logic       agc_fade;
  logic       agc_loud;
  // The wideband low flag is left unused, because the in-band gain makes up a wideband level
  // that is low, and the in-band loop's own flag covers what reaches the interpolators.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       agc_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       loop_hold;
  logic       dc_freeze;
  logic       iq_freeze;
  logic [3:0] gear_step;
  logic [3:0] dc_shift;
  logic [3:0] iq_shift;
  logic       gear_tracking;
  logic       gear_update;
  logic       gear_restart;
  logic       agc_hold_end;

  // A fade seen by a running AGC also holds the DC and IQ loops, because the IQ statistics of a
  // faded input measure the residual DC and not the imbalance.
  assign loop_hold = agc_fade && !i_cfg.agc_override && !i_cfg.agc_freeze;
  assign dc_freeze = i_cfg.dc_freeze || loop_hold;
  assign iq_freeze = i_cfg.iq_freeze || loop_hold;
  assign gear_update = dc_stat_valid && !loop_hold;

  // a dropout may hand over to another converter, so the gear starts again from acquisition
  assign gear_restart = i_cfg.gear_restart || i_restart;

  rdm_front_gear u_gear (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_restart       (gear_restart),
      .i_dwell         (i_cfg.gear_dwell),
      .i_dc_acq_shift  (i_cfg.dc_acq_shift),
      .i_dc_track_shift(i_cfg.dc_shift),
      .i_iq_acq_shift  (i_cfg.iq_acq_shift),
      .i_iq_track_shift(i_cfg.iq_shift),
      .i_update        (gear_update),
      .o_step          (gear_step),
      .o_dc_shift      (dc_shift),
      .o_iq_shift      (iq_shift),
      .o_tracking      (gear_tracking)
  );

  // dc loop
  logic                        dc_stat_valid_im;
  logic signed [DC_STAT_W-1:0] dc_stat_re;
  logic signed [DC_STAT_W-1:0] dc_stat_im;
  logic                        dc_sat_re;
  logic                        dc_sat_im;

  rdm_front_sum #(
      .COUNT(LANES),
      .IN_W (MID_W)
  ) u_dc_sum_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_1_r),
      .i_terms(u_re_1_r),
      .o_valid(dc_stat_valid),
      .o_sum  (dc_stat_re)
  );

  rdm_front_sum #(
      .COUNT(LANES),
      .IN_W (MID_W)
  ) u_dc_sum_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_1_r),
      .i_terms(u_im_1_r),
      .o_valid(dc_stat_valid_im),
      .o_sum  (dc_stat_im)
  );

  // residual dc over the hold
  logic                         mean_full;
  logic                         dc_jump;
  logic        [      MEAN_W:0] mean_count_r;
  logic signed [MEAN_SUM_W-1:0] mean_re_r;
  logic signed [MEAN_SUM_W-1:0] mean_im_r;
  logic signed [MEAN_SUM_W-1:0] mean_re_round;
  logic signed [MEAN_SUM_W-1:0] mean_im_round;
  logic signed [     EST_W-1:0] dc_jump_re;
  logic signed [     EST_W-1:0] dc_jump_im;

  assign mean_full = mean_count_r[MEAN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !loop_hold) begin
      mean_count_r <= '0;
      mean_re_r    <= '0;
      mean_im_r    <= '0;
    end else if (dc_stat_valid && !mean_full) begin
      mean_count_r <= mean_count_r + 1'b1;
      mean_re_r    <= mean_re_r + MEAN_SUM_W'(dc_stat_re);
      mean_im_r    <= mean_im_r + MEAN_SUM_W'(dc_stat_im);
    end
  end

  // The DC estimate still holds the unique word and header line of the level before the hold.
  // After a step down that line is far above the new signal's, and the tracking shift would take
  // 2^18 clocks or more to remove it. When a hold runs out on an input that stayed faint, the
  // mean residual over its first 2^12 vectors is therefore added to the estimate at once.
  assign mean_re_round = mean_re_r + MEAN_ROUND;
  assign mean_im_round = mean_im_r + MEAN_ROUND;
  assign dc_jump_re = EST_W'(mean_re_round >>> MEAN_SHIFT);
  assign dc_jump_im = EST_W'(mean_im_round >>> MEAN_SHIFT);
  assign dc_jump = agc_hold_end && loop_hold && mean_full && !i_cfg.dc_freeze;

  rdm_front_acc #(
      .STAT_W(DC_STAT_W)
  ) u_dc_acc_re (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_override  (i_cfg.dc_override),
      .i_freeze    (dc_freeze),
      .i_load      (i_cfg.dc_re),
      .i_shift     (dc_shift),
      .i_valid     (dc_stat_valid),
      .i_jump      (dc_jump),
      .i_jump_value(dc_jump_re),
      .i_stat      (dc_stat_re),
      .o_estimate  (dc_re),
      .o_sat       (dc_sat_re)
  );

  rdm_front_acc #(
      .STAT_W(DC_STAT_W)
  ) u_dc_acc_im (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_override  (i_cfg.dc_override),
      .i_freeze    (dc_freeze),
      .i_load      (i_cfg.dc_im),
      .i_shift     (dc_shift),
      .i_valid     (dc_stat_valid_im),
      .i_jump      (dc_jump),
      .i_jump_value(dc_jump_im),
      .i_stat      (dc_stat_im),
      .o_estimate  (dc_im),
      .o_sat       (dc_sat_im)
  );

  // iq loops
  logic                           gain_stat_valid;
  logic                           phase_stat_valid;
  logic signed [   IQ_STAT_W-1:0] gain_stat;
  logic signed [CROSS_STAT_W-1:0] phase_stat;
  logic                           gain_sat;
  logic                           phase_sat;

  rdm_front_sum #(
      .COUNT(LANES),
      .IN_W (ABS_W)
  ) u_gain_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_5_r),
      .i_terms(gain_stat_5_r),
      .o_valid(gain_stat_valid),
      .o_sum  (gain_stat)
  );

  rdm_front_sum #(
      .COUNT(LANES),
      .IN_W (CROSS_W)
  ) u_phase_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_5_r),
      .i_terms(phase_stat_5_r),
      .o_valid(phase_stat_valid),
      .o_sum  (phase_stat)
  );

  rdm_front_acc #(
      .STAT_W(IQ_STAT_W)
  ) u_gain_acc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_override  (i_cfg.iq_override),
      .i_freeze    (iq_freeze),
      .i_load      (i_cfg.iq_gain),
      .i_shift     (iq_shift),
      .i_valid     (gain_stat_valid),
      .i_jump      (1'b0),
      .i_jump_value('0),
      .i_stat      (gain_stat),
      .o_estimate  (iq_gain),
      .o_sat       (gain_sat)
  );

  rdm_front_acc #(
      .STAT_W(CROSS_STAT_W)
  ) u_phase_acc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_override  (i_cfg.iq_override),
      .i_freeze    (iq_freeze),
      .i_load      (i_cfg.iq_phase),
      .i_shift     (iq_shift),
      .i_valid     (phase_stat_valid),
      .i_jump      (1'b0),
      .i_jump_value('0),
      .i_stat      (phase_stat),
      .o_estimate  (iq_phase),
      .o_sat       (phase_sat)
  );

  // wideband agc
  logic agc_sat;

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
      .i_valid   (valid_6_r),
      .i_vec     (out_6_r),
      .o_gain    (agc_gain),
      .o_fade    (agc_fade),
      .o_loud    (agc_loud),
      .o_low     (agc_low),
      .o_hold_end(agc_hold_end),
      .o_sat     (agc_sat)
  );

  // outputs
  assign o_valid = valid_6_r;
  assign o_vec   = out_6_r;
  assign o_loud = agc_loud;

  assign o_stat.dc_re    = dc_re;
  assign o_stat.dc_im    = dc_im;
  assign o_stat.iq_gain  = iq_gain;
  assign o_stat.iq_phase = iq_phase;
  assign o_stat.agc_gain = agc_gain;
  assign o_stat.gear_step = gear_step;
  assign o_stat.gear_tracking = gear_tracking;
  assign o_stat.dc_shift = dc_shift;
  assign o_stat.iq_shift = iq_shift;

  assign o_evt.dc_sat   = dc_count_r;
  assign o_evt.iq_sat   = iq_count_r;
  assign o_evt.agc_sat  = agc_count_r;
  assign o_evt.loop_sat = dc_sat_re || dc_sat_im || gain_sat || phase_sat || agc_sat;

`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 2 && (LANES & (LANES - 1)) == 0)
    else $fatal(1, "rdm_front needs a power-of-two lane count");
  end

  property p_stat_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
      dc_stat_valid == dc_stat_valid_im && gain_stat_valid == phase_stat_valid;
  endproperty
  a_stat_aligned :
  assert property (p_stat_aligned);

  property p_dc_stat_delay;
    @(posedge i_clk) disable iff (!i_rst_n) valid_1_r |-> ##(LOG_LANES) dc_stat_valid;
  endproperty
  a_dc_stat_delay :
  assert property (p_dc_stat_delay);

  property p_counts_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
      dc_count_r <= LANE_COUNT && iq_count_r <= LANE_COUNT && agc_count_r <= LANE_COUNT;
  endproperty
  a_counts_bounded :
  assert property (p_counts_bounded);

  property p_dc_jump_after_window;
    @(posedge i_clk) disable iff (!i_rst_n) dc_jump |-> mean_full && !$isunknown(
        {dc_jump_re, dc_jump_im}
    );
  endproperty
  a_dc_jump_after_window :
  assert property (p_dc_jump_after_window);

  property p_mean_count_stops;
    @(posedge i_clk) disable iff (!i_rst_n) mean_full && loop_hold |=> mean_full && $stable(
        mean_re_r
    ) && $stable(
        mean_im_r
    );
  endproperty
  a_mean_count_stops :
  assert property (p_mean_count_stops);

  property p_output_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
        o_vec
    );
  endproperty
  a_output_known :
  assert property (p_output_known);
`endif

endmodule
