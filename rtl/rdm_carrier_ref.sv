module rdm_carrier_ref
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [          15:0] i_amp_target,
    input  logic                           i_slip_en,
    input  logic          [          15:0] i_slip_limit,
    input  logic                           i_ref_valid,
    input  logic signed   [     SUM_W-1:0] i_ref_re,
    input  logic signed   [     SUM_W-1:0] i_ref_im,
    input  ref_meta_t                      i_ref_meta,
    input  logic          [    SLOT_W-1:0] i_read_slot [2],
    output ref_entry_t                     o_entry     [2],
    output carrier_stat_t                  o_stat,
    output logic                           o_gain_sat,
    output logic                           o_zero_ref,
    output logic                           o_adv_valid,
    output logic signed   [   SLOPE_W-1:0] o_adv_slope,
    output logic signed   [ PHASE16_W-1:0] o_adv_step,
    output logic                           o_adv_near,
    output logic                           o_slip,
    output logic          [FRAME_ID_W-1:0] o_slip_id
);

  localparam int META_TAP = CORDIC_LAT - RECIP_LAT;
  localparam int SLOPE_LAT = 3;
  localparam int DIST_LEN_W = $clog2(POS_W + 1);
  localparam int MAG_LEN_W = $clog2(MAG_W + 1);
  localparam int BLK_LEN_LEN_W = $clog2(BLOCK_LEN_W + 1);
  localparam logic [15:0] SQRT2_Q14 = 16'd23170;
  localparam logic [15:0] AMP_SCALE = 16'd28141;
  localparam logic [ANGLE_W-1:0] ANGLE_HALF_LSB = ANGLE_W'(2'd2);
  localparam logic [MAG_LEN_W-1:0] GAIN_SHIFT = MAG_LEN_W'(3'd3);
  localparam int UW_FILT_SHIFT = 3;
  localparam logic signed [7:0] AMP_SHIFT_BASE = 8'sd16;
  localparam logic [POS_W-1:0] NEAR_DISTANCE = POS_W'(1) << FLL_NEAR_LOG2;
  // 32 per symbol and rail, the level of the pull-in estimator's signal floor
  localparam int REF_FLOOR_LOG2 = 5;

  // reference angle and magnitude
  logic signed [  MAG_W-1:0] vec_x;
  /* verilator lint_off UNUSEDSIGNAL */
  // the vectoring residual is not needed
  logic signed [  MAG_W-1:0] vec_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ANGLE_W-1:0] vec_angle;
  logic                      vec_valid;

  rdm_carrier_cordic #(
      .VECTORING(1'b1),
      .DATA_W   (SUM_W),
      .GUARD    (0),
      .WORK_W   (MAG_W)
  ) u_vector (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ref_valid),
      .i_x    (i_ref_re),
      .i_y    (i_ref_im),
      .i_angle(16'd0),
      .o_x    (vec_x),
      .o_y    (vec_y),
      .o_angle(vec_angle),
      .o_valid(vec_valid)
  );

  // A reference whose sum lies inside the floor on both rails has no usable phase, as over a
  // fade. It is unlinked, and so is the next one, so it enters no slope, loop estimate or slip
  // check.
  logic                    ref_zero;
  logic                    prev_zero_r;
  logic signed [SUM_W-1:0] ref_floor;
  ref_meta_t               meta_in;

  assign ref_floor = signed'(SUM_W'(i_ref_meta.len) << REF_FLOOR_LOG2);
  assign ref_zero = i_ref_re < ref_floor && i_ref_re > -ref_floor
                 && i_ref_im < ref_floor && i_ref_im > -ref_floor;

  always_comb begin
    meta_in        = i_ref_meta;
    meta_in.linked = i_ref_meta.linked && !ref_zero && !prev_zero_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_zero_r <= 1'b0;
    end else if (i_ref_valid) begin
      prev_zero_r <= ref_zero;
    end
  end

  // metadata alongside the cordic
  ref_meta_t                  meta_r       [CORDIC_LAT];
  logic      [CORDIC_LAT-1:0] meta_valid_r;
  logic      [CORDIC_LAT-1:0] zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= '0;
    end else begin
      meta_valid_r <= {meta_valid_r[CORDIC_LAT-2:0], i_ref_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[0] <= meta_in;
    zero_r    <= {zero_r[CORDIC_LAT-2:0], ref_zero};
    for (int m = 1; m < CORDIC_LAT; m++) begin
      meta_r[m] <= meta_r[m-1];
    end
  end

  // distance reciprocals, timed to meet the phase step
  logic [          15:0] dist_recip;
  logic [DIST_LEN_W-1:0] dist_len;
  logic [          15:0] uw_dist_recip;
  logic [DIST_LEN_W-1:0] uw_dist_len;

  rdm_carrier_recip #(
      .VALUE_W(POS_W)
  ) u_dist_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(meta_valid_r[META_TAP] && meta_r[META_TAP].linked),
      .i_value(meta_r[META_TAP].distance),
      .o_recip(dist_recip),
      .o_len  (dist_len)
  );

  rdm_carrier_recip #(
      .VALUE_W(POS_W)
  ) u_uw_dist_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(meta_valid_r[META_TAP] && meta_r[META_TAP].linked && meta_r[META_TAP].uw),
      .i_value(meta_r[META_TAP].uw_distance),
      .o_recip(uw_dist_recip),
      .o_len  (uw_dist_len)
  );

  // phase and magnitude
  logic      [PHASE16_W-1:0] last_phase_r;
  logic      [PHASE16_W-1:0] uw_phase_r;
  logic                      r1_valid_r;
  logic      [PHASE16_W-1:0] r1_phase_r;
  logic      [    MAG_W-1:0] r1_mag_r;
  logic                      r1_zero_r;
  ref_meta_t                 r1_meta_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= vec_valid;
    end
  end

  // the reference phase plus the applied phase at its centre
  logic [  ANGLE_W-1:0] anchor_bias_r;
  logic [PHASE16_W-1:0] r1_base_r;

  always_ff @(posedge i_clk) begin
    anchor_bias_r <= meta_r[CORDIC_LAT-2].applied[APPLIED_W-1-:ANGLE_W] + ANGLE_HALF_LSB;
  end

  // advance that the filtered slope predicts between two unique words, modulo one cycle
  logic signed [SLOPE_W-1:0] uw_filt_r;
  logic [PHASE16_W-1:0] r1_uw_pred_high_r;
  logic [PHASE16_W-1:0] r1_uw_pred_low_r;

  always_ff @(posedge i_clk) begin
    r1_uw_pred_high_r <= uw_filt_r[APPLIED_W-1-:PHASE16_W] * meta_r[CORDIC_LAT-1].uw_distance;
    r1_uw_pred_low_r  <= PHASE16_W'((APPLIED_W'(uw_filt_r[PHASE16_W-1:0])
                                     * APPLIED_W'(meta_r[CORDIC_LAT-1].uw_distance)) >> PHASE16_W);
  end

  always_ff @(posedge i_clk) begin
    r1_phase_r <= PHASE16_W'(((zero_r[CORDIC_LAT-1] ? '0 : vec_angle) + anchor_bias_r) >> 2);
    r1_base_r  <= last_phase_r + meta_r[CORDIC_LAT-1].base_advance[APPLIED_W-1-:PHASE16_W];
    r1_mag_r   <= unsigned'(vec_x);
    r1_zero_r  <= zero_r[CORDIC_LAT-1];
    r1_meta_r  <= meta_r[CORDIC_LAT-1];
  end

  // unwrapping
  logic signed [ PHASE16_W-1:0] step;
  logic signed [STEP_SUM_W-1:0] step_sum_r;
  logic                         uw_chain_r;
  logic                         r2_valid_r;
  logic signed [STEP_SUM_W-1:0] r2_step_r;
  logic signed [STEP_SUM_W-1:0] r2_uw_step_r;
  logic signed [ PHASE16_W-1:0] r2_uw_dev_r;
  logic                         r2_step_ok_r;
  logic                         r2_uw_ok_r;
  logic        [ PHASE16_W-1:0] r2_phase_r;
  ref_meta_t                    r2_meta_r;
  logic                         r2_zero_r;
  logic        [          15:0] r2_dist_recip_r;
  logic        [DIST_LEN_W-1:0] r2_dist_len_r;
  logic        [          15:0] r2_uw_dist_recip_r;
  logic        [DIST_LEN_W-1:0] r2_uw_dist_len_r;

  assign step = signed'(r1_phase_r - r1_base_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_sum_r   <= '0;
      uw_chain_r   <= 1'b0;
      last_phase_r <= '0;
      uw_phase_r   <= '0;
      r2_valid_r   <= 1'b0;
    end else begin
      r2_valid_r <= r1_valid_r;
      if (r1_valid_r) begin
        last_phase_r <= r1_phase_r;
        if (r1_meta_r.uw) begin
          step_sum_r <= '0;
          uw_chain_r <= 1'b1;
          uw_phase_r <= r1_phase_r;
        end else if (r1_meta_r.linked) begin
          step_sum_r <= step_sum_r + STEP_SUM_W'(step);
        end else begin
          step_sum_r <= '0;
          uw_chain_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    r2_step_r          <= STEP_SUM_W'(step);
    r2_uw_step_r       <= step_sum_r + STEP_SUM_W'(step);
    r2_uw_dev_r        <= signed'(r1_phase_r - uw_phase_r - r1_uw_pred_high_r - r1_uw_pred_low_r);
    r2_step_ok_r       <= r1_meta_r.linked;
    r2_uw_ok_r         <= r1_meta_r.linked && uw_chain_r && r1_meta_r.in_step;
    r2_phase_r         <= r1_phase_r;
    r2_meta_r          <= r1_meta_r;
    r2_zero_r          <= r1_zero_r;
    r2_dist_recip_r    <= dist_recip;
    r2_dist_len_r      <= dist_len;
    r2_uw_dist_recip_r <= uw_dist_recip;
    r2_uw_dist_len_r   <= uw_dist_len;
  end

  // slopes
  logic signed [SLOPE_W-1:0] step_slope;
  logic signed [SLOPE_W-1:0] uw_slope;
  logic signed [SLOPE_W-1:0] uw_dev_slope;

  rdm_carrier_slope #(
      .DELTA_W(STEP_SUM_W),
      .LEN_W  (DIST_LEN_W),
      .SLOPE_W(SLOPE_W)
  ) u_step_slope (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r2_valid_r && r2_step_ok_r),
      .i_delta(r2_step_r),
      .i_recip(r2_dist_recip_r),
      .i_len  (r2_dist_len_r),
      .o_slope(step_slope)
  );

  rdm_carrier_slope #(
      .DELTA_W(STEP_SUM_W),
      .LEN_W  (DIST_LEN_W),
      .SLOPE_W(SLOPE_W)
  ) u_uw_slope (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r2_valid_r && r2_uw_ok_r && r2_meta_r.uw),
      .i_delta(r2_uw_step_r),
      .i_recip(r2_uw_dist_recip_r),
      .i_len  (r2_uw_dist_len_r),
      .o_slope(uw_slope)
  );

  rdm_carrier_slope #(
      .DELTA_W(STEP_SUM_W),
      .LEN_W  (DIST_LEN_W),
      .SLOPE_W(SLOPE_W)
  ) u_uw_dev_slope (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r2_valid_r && r2_uw_ok_r && r2_meta_r.uw),
      .i_delta(STEP_SUM_W'(r2_uw_dev_r)),
      .i_recip(r2_uw_dist_recip_r),
      .i_len  (r2_uw_dist_len_r),
      .o_slope(uw_dev_slope)
  );

  logic      [SLOPE_LAT-1:0] sl_valid_r;
  logic      [SLOPE_LAT-1:0] sl_step_ok_r;
  logic      [SLOPE_LAT-1:0] sl_uw_ok_r;
  logic      [PHASE16_W-1:0] sl_phase_r   [SLOPE_LAT];
  logic      [PHASE16_W-1:0] sl_step_r    [SLOPE_LAT];
  ref_meta_t                 sl_meta_r    [SLOPE_LAT];
  logic      [SLOPE_LAT-1:0] sl_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sl_valid_r <= '0;
    end else begin
      sl_valid_r <= {sl_valid_r[SLOPE_LAT-2:0], r2_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    sl_step_ok_r  <= {sl_step_ok_r[SLOPE_LAT-2:0], r2_step_ok_r};
    sl_uw_ok_r    <= {sl_uw_ok_r[SLOPE_LAT-2:0], r2_uw_ok_r};
    sl_zero_r     <= {sl_zero_r[SLOPE_LAT-2:0], r2_zero_r};
    sl_phase_r[0] <= r2_phase_r;
    sl_step_r[0]  <= r2_step_r[PHASE16_W-1:0];
    sl_meta_r[0]  <= r2_meta_r;
    for (int m = 1; m < SLOPE_LAT; m++) begin
      sl_phase_r[m] <= sl_phase_r[m-1];
      sl_step_r[m]  <= sl_step_r[m-1];
      sl_meta_r[m]  <= sl_meta_r[m-1];
    end
  end

  // cycle slip, the step against the one that the filtered unique-word slope predicts
  logic                        uw_filt_ok_r;
  logic                        last_uw_interp_r;
  logic        [APPLIED_W-1:0] pred_rate_r;
  logic                        pred_ok_r;
  logic        [PHASE16_W-1:0] pred_high_r;
  logic        [PHASE16_W-1:0] pred_low_r;
  logic        [PHASE16_W-1:0] chk_step_r;
  logic                        chk_ok_r;
  logic signed [PHASE16_W-1:0] dev_r;
  logic                        dev_ok_r;
  logic                        over_r;
  logic        [  PHASE16_W:0] dev_size;

  always_ff @(posedge i_clk) begin
    pred_rate_r <= unsigned'(uw_filt_r) - r1_meta_r.base_freq;
    pred_ok_r   <= uw_filt_ok_r && last_uw_interp_r && r1_meta_r.linked && i_slip_en;
  end

  // the advance is only needed modulo one cycle, from two 16-bit products
  always_ff @(posedge i_clk) begin
    pred_high_r <= pred_rate_r[APPLIED_W-1-:PHASE16_W] * r2_meta_r.distance;
    pred_low_r  <= PHASE16_W'((APPLIED_W'(pred_rate_r[PHASE16_W-1:0]) * APPLIED_W'(r2_meta_r.distance))
                              >> PHASE16_W);
    chk_step_r <= r2_step_r[PHASE16_W-1:0];
    chk_ok_r <= pred_ok_r;
    dev_r <= signed'(chk_step_r - pred_high_r - pred_low_r);
    dev_ok_r <= chk_ok_r;
    over_r <= dev_ok_r && dev_size > {1'b0, i_slip_limit};
  end

  assign dev_size = unsigned'(dev_r[PHASE16_W-1] ? -(PHASE16_W + 1)'(dev_r) : (PHASE16_W + 1)'(dev_r));

  // unique-word slope filter, difference stage
  logic                         f1_valid_r;
  logic                         f1_step_ok_r;
  logic                         f1_uw_ok_r;
  logic        [ PHASE16_W-1:0] f1_phase_r;
  logic                         f1_uw_r;
  logic        [     POS_W-1:0] f1_center_r;
  logic        [     SEQ_W-1:0] f1_seq_r;
  logic signed [   SLOPE_W-1:0] f1_step_slope_r;
  logic signed [   SLOPE_W-1:0] f1_uw_slope_r;
  logic signed [   SLOPE_W-1:0] f1_dev_slope_r;
  logic signed [   SLOPE_W-1:0] f1_step_rem_r;
  logic signed [ PHASE16_W-1:0] f1_step_r;
  logic                         f1_near_r;
  logic signed [   SLOPE_W-1:0] uw_filt;
  logic                         f1_slip_r;
  logic        [FRAME_ID_W-1:0] f1_frame_id_r;
  logic                         f1_zero_r;
  logic                         chain_slip_r;
  logic                         uw_skip;
  logic                         f1_interp_r;
  logic                         last_uw_skip_r;
  logic                         uw_reload;
  logic                         slip_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= sl_valid_r[SLOPE_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    f1_step_ok_r    <= sl_step_ok_r[SLOPE_LAT-1];
    f1_uw_ok_r      <= sl_uw_ok_r[SLOPE_LAT-1];
    f1_phase_r      <= sl_phase_r[SLOPE_LAT-1];
    f1_uw_r         <= sl_meta_r[SLOPE_LAT-1].uw;
    f1_center_r     <= sl_meta_r[SLOPE_LAT-1].center;
    f1_seq_r        <= sl_meta_r[SLOPE_LAT-1].seq;
    f1_frame_id_r   <= sl_meta_r[SLOPE_LAT-1].frame_id;
    f1_interp_r     <= sl_meta_r[SLOPE_LAT-1].interp;
    f1_zero_r       <= sl_zero_r[SLOPE_LAT-1];
    f1_slip_r       <= over_r;
    f1_step_rem_r   <= step_slope;
    f1_step_r       <= signed'(sl_step_r[SLOPE_LAT-1]);
    f1_near_r       <= sl_meta_r[SLOPE_LAT-1].distance < NEAR_DISTANCE;
    f1_step_slope_r <= step_slope + signed'(sl_meta_r[SLOPE_LAT-1].base_freq);
    f1_uw_slope_r   <= uw_slope + signed'(sl_meta_r[SLOPE_LAT-1].base_freq);
    f1_dev_slope_r  <= uw_dev_slope;
  end

  // The filter follows the unique-word anchors against its own prediction, which no step of the
  // loop frequency enters. The first slope of a chain, and a restart, load the slope measured
  // against the base frequency instead.
  assign uw_filt = uw_filt_ok_r && !uw_reload ? uw_filt_r + (f1_dev_slope_r >>> UW_FILT_SHIFT)
                                               : f1_uw_slope_r;

  // a slip anywhere since the last unique word keeps its slope out of the filter
  assign slip_seen = f1_slip_r || chain_slip_r;
  assign uw_skip = slip_seen && !uw_reload;

  // The filter restarts at the first frame of the tracking stage, because the slopes taken in
  // pull-in may have wrapped, and after a second slip in a row, because then the filter and not
  // the channel is wrong.
  assign uw_reload = f1_uw_r && ((f1_interp_r && !last_uw_interp_r) || (slip_seen && last_uw_skip_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_uw_interp_r <= 1'b0;
      last_uw_skip_r   <= 1'b0;
    end else if (f1_valid_r && f1_uw_r) begin
      last_uw_interp_r <= f1_interp_r;
      last_uw_skip_r   <= slip_seen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_slip_r <= 1'b0;
    end else if (f1_valid_r) begin
      chain_slip_r <= !f1_uw_r && f1_step_ok_r && slip_seen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uw_filt_ok_r <= 1'b0;
    end else if (f1_valid_r && f1_uw_r && !uw_skip) begin
      uw_filt_ok_r <= f1_uw_ok_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f1_valid_r && f1_uw_r && f1_uw_ok_r && !uw_skip) begin
      uw_filt_r <= uw_filt;
    end
  end

  // phase advance between linked references, except across a slip
  assign o_adv_valid = f1_valid_r && f1_step_ok_r && !f1_slip_r;
  assign o_adv_slope = f1_step_rem_r;
  assign o_adv_step  = f1_step_r;
  assign o_adv_near  = f1_near_r;
  assign o_slip      = f1_valid_r && f1_slip_r;
  assign o_slip_id   = f1_frame_id_r;
  assign o_zero_ref  = f1_valid_r && f1_zero_r;

  // reference table
  logic        [PHASE16_W-1:0] tab_phase_r   [REF_SLOTS];
  logic        [    POS_W-1:0] tab_center_r  [REF_SLOTS];
  logic signed [  SLOPE_W-1:0] tab_back_r    [REF_SLOTS];
  logic signed [  SLOPE_W-1:0] tab_fwd_r     [REF_SLOTS];
  logic        [   GAIN_W-1:0] tab_gain_r    [REF_SLOTS];
  logic        [    SEQ_W-1:0] tab_seq_r     [REF_SLOTS];
  logic        [REF_SLOTS-1:0] tab_back_ok_r;
  logic        [REF_SLOTS-1:0] tab_fwd_ok_r;
  logic                        tab_write;
  logic        [   SLOT_W-1:0] tab_slot;
  logic        [   SLOT_W-1:0] tab_prev_slot;
  logic                        gain_write;
  logic        [   SLOT_W-1:0] gain_slot;
  logic        [   GAIN_W-1:0] gain_value;

  // Pilot references of a frame without interpolation take no entry, because its symbols all
  // read its unique word, which up to 64 pilot blocks would otherwise overwrite.
  assign tab_write     = f1_valid_r && (f1_uw_r || f1_interp_r);
  assign tab_slot      = f1_seq_r[SLOT_W-1:0];
  assign tab_prev_slot = tab_slot - SLOT_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_back_ok_r <= '0;
      tab_fwd_ok_r  <= '0;
    end else if (tab_write) begin
      tab_back_ok_r[tab_slot]     <= !f1_uw_r ? f1_step_ok_r : uw_skip ? uw_filt_ok_r : f1_uw_ok_r;
      tab_fwd_ok_r[tab_slot]      <= 1'b0;
      tab_fwd_ok_r[tab_prev_slot] <= f1_step_ok_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tab_write) begin
      tab_phase_r[tab_slot]    <= f1_phase_r;
      tab_center_r[tab_slot]   <= f1_center_r;
      tab_back_r[tab_slot]     <= !f1_uw_r ? f1_step_slope_r : uw_skip ? uw_filt_r : uw_filt;
      tab_seq_r[tab_slot]      <= f1_seq_r;
      tab_fwd_r[tab_prev_slot] <= f1_step_slope_r;
    end
    if (gain_write) begin
      tab_gain_r[gain_slot] <= gain_value;
    end
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      o_entry[r].phase   = tab_phase_r[i_read_slot[r]];
      o_entry[r].center  = tab_center_r[i_read_slot[r]];
      o_entry[r].back    = tab_back_r[i_read_slot[r]];
      o_entry[r].back_ok = tab_back_ok_r[i_read_slot[r]];
      o_entry[r].fwd     = tab_fwd_r[i_read_slot[r]];
      o_entry[r].fwd_ok  = tab_fwd_ok_r[i_read_slot[r]];
      o_entry[r].gain    = tab_gain_r[i_read_slot[r]];
      o_entry[r].seq     = tab_seq_r[i_read_slot[r]];
    end
  end

  // gain reciprocals
  logic [    MAG_LEN_W-1:0] mag_len;
  logic [             15:0] mag_recip;
  logic [    MAG_LEN_W-1:0] mag_recip_len;
  logic [             15:0] len_recip;
  logic [BLK_LEN_LEN_W-1:0] len_recip_len;

  rdm_carrier_recip #(
      .VALUE_W(MAG_W)
  ) u_mag_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r1_valid_r && r1_mag_r != '0),
      .i_value(r1_mag_r),
      .o_recip(mag_recip),
      .o_len  (mag_recip_len)
  );

  rdm_carrier_recip #(
      .VALUE_W(BLOCK_LEN_W)
  ) u_len_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r1_valid_r),
      .i_value(r1_meta_r.len),
      .o_recip(len_recip),
      .o_len  (len_recip_len)
  );

  always_comb begin
    mag_len = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (r1_mag_r[b]) begin
        mag_len = MAG_LEN_W'(unsigned'(b + 1));
      end
    end
  end

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [15:0]       len_scaled;
    logic [15:0]       mant;
    logic              zero;
    logic              write;
    logic [15:0]       target;
  } gain_meta_t;

  logic       [RECIP_LAT-1:0] gm_valid_r;
  gain_meta_t                 gm_r       [RECIP_LAT];
  gain_meta_t                 gm_in;

  assign gm_in.slot       = r1_meta_r.seq[SLOT_W-1:0];
  assign gm_in.len_scaled = 16'((22'(r1_meta_r.len) * 22'(SQRT2_Q14)) >> 6);
  assign gm_in.mant       = 16'({r1_mag_r, 16'd0} >> mag_len);
  assign gm_in.zero       = r1_zero_r;
  assign gm_in.write      = r1_meta_r.uw || r1_meta_r.interp;
  assign gm_in.target     = i_amp_target;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gm_valid_r <= '0;
    end else begin
      gm_valid_r <= {gm_valid_r[RECIP_LAT-2:0], r1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    gm_r[0] <= gm_in;
    for (int m = 1; m < RECIP_LAT; m++) begin
      gm_r[m] <= gm_r[m-1];
    end
  end

  // gain and amplitude products
  logic                     g1_valid_r;
  logic [       SLOT_W-1:0] g1_slot_r;
  logic                     g1_zero_r;
  logic                     g1_write_r;
  logic [             15:0] g1_target_r;
  logic [    MAG_LEN_W-1:0] g1_mag_len_r;
  logic [BLK_LEN_LEN_W-1:0] g1_len_len_r;
  logic [             15:0] g1_w_r;
  logic [             16:0] g1_a1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_valid_r <= 1'b0;
    end else begin
      g1_valid_r <= gm_valid_r[RECIP_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    g1_slot_r    <= gm_r[RECIP_LAT-1].slot;
    g1_zero_r    <= gm_r[RECIP_LAT-1].zero;
    g1_write_r   <= gm_r[RECIP_LAT-1].write;
    g1_target_r  <= gm_r[RECIP_LAT-1].target;
    g1_mag_len_r <= mag_recip_len;
    g1_len_len_r <= len_recip_len;
    g1_w_r       <= 16'((32'(gm_r[RECIP_LAT-1].len_scaled) * 32'(mag_recip)) >> 14);
    g1_a1_r      <= 17'((32'(gm_r[RECIP_LAT-1].mant) * 32'(len_recip)) >> 14);
  end

  logic                     g2_valid_r;
  logic [       SLOT_W-1:0] g2_slot_r;
  logic                     g2_zero_r;
  logic                     g2_write_r;
  logic [    MAG_LEN_W-1:0] g2_mag_len_r;
  logic [BLK_LEN_LEN_W-1:0] g2_len_len_r;
  logic [             31:0] g2_prod_r;
  logic [             16:0] g2_a2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g2_valid_r <= 1'b0;
    end else begin
      g2_valid_r <= g1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    g2_slot_r    <= g1_slot_r;
    g2_zero_r    <= g1_zero_r;
    g2_write_r   <= g1_write_r;
    g2_mag_len_r <= g1_mag_len_r;
    g2_len_len_r <= g1_len_len_r;
    g2_prod_r    <= 32'(g1_target_r) * 32'(g1_w_r);
    g2_a2_r      <= 17'((33'(g1_a1_r) * 33'(AMP_SCALE)) >> 16);
  end

  // final shifts with clamping
  logic        [63:0] gain_wide;
  logic        [63:0] amp_wide;
  logic        [15:0] amp_value;
  logic signed [ 7:0] amp_shift;

  assign amp_shift = signed'(8'(g2_mag_len_r)) - AMP_SHIFT_BASE - signed'(8'(g2_len_len_r));

  always_comb begin
    if (g2_mag_len_r >= GAIN_SHIFT) begin
      gain_wide = 64'(g2_prod_r) >> (g2_mag_len_r - GAIN_SHIFT);
    end else begin
      gain_wide = 64'(g2_prod_r) << (GAIN_SHIFT - g2_mag_len_r);
    end
    o_gain_sat = g2_valid_r && g2_write_r && !g2_zero_r && gain_wide > 64'(16'hffff);
    gain_value = g2_zero_r ? UNITY_GAIN : gain_wide > 64'(16'hffff) ? 16'hffff : gain_wide[15:0];
    if (amp_shift >= 8'sd0) begin
      amp_wide = 64'(g2_a2_r) << amp_shift;
    end else begin
      amp_wide = 64'(g2_a2_r) >> (-amp_shift);
    end
    amp_value = amp_wide > 64'(16'hffff) ? 16'hffff : amp_wide[15:0];
  end

  assign gain_write = g2_valid_r && g2_write_r;
  assign gain_slot  = g2_slot_r;

  // status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat <= '0;
    end else begin
      if (f1_valid_r && !f1_zero_r) begin
        o_stat.phase <= signed'(f1_phase_r);
      end
      if (g2_valid_r && !g2_zero_r) begin
        o_stat.amp <= amp_value;
      end
    end
  end

`ifndef SYNTHESIS
  // the gain of a reference is written after its phase and slopes
  a_gain_after_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gain_write |-> tab_seq_r[gain_slot][SLOT_W-1:0] == gain_slot);

  // the slope filter takes one unique word per two clocks at most
  a_uw_filt_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (f1_valid_r && f1_uw_r) |-> !(sl_valid_r[SLOPE_LAT-1] && sl_meta_r[SLOPE_LAT-1].uw));

  // the filter has taken the previous unique word when the next reference is checked
  function automatic logic uw_in_flight();
    uw_in_flight = (r2_valid_r && r2_meta_r.uw) || (f1_valid_r && f1_uw_r);
    for (int m = 0; m < SLOPE_LAT; m++) begin
      uw_in_flight = uw_in_flight || (sl_valid_r[m] && sl_meta_r[m].uw);
    end
  endfunction

  a_filter_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r1_valid_r |-> !uw_in_flight());

  // the unique-word prediction is formed a clock earlier, after the previous unique word
  a_uw_pred_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (meta_valid_r[CORDIC_LAT-1] && meta_r[CORDIC_LAT-1].uw) |->
      !uw_in_flight() && !(r1_valid_r && r1_meta_r.uw));

  // the step sum cannot overflow between two unique words, which are at most 64 steps apart
  function automatic logic step_sum_fits();
    logic signed [STEP_SUM_W:0] exact;
    exact = (STEP_SUM_W + 1)'(step_sum_r) + (STEP_SUM_W + 1)'(step);
    step_sum_fits = exact[STEP_SUM_W] == exact[STEP_SUM_W-1];
  endfunction

  a_step_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (r1_valid_r && r1_meta_r.linked) |-> step_sum_fits());
`endif

endmodule
