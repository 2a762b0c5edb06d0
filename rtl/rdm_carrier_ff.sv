module rdm_carrier_ff
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
#(
    parameter int WORD_PTS = GW_WORD_PTS
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  carrier_cfg_t                            i_cfg,
    input  frame_cfg_t    [           1:0]          i_frame_cfg,
    input  logic                                    i_valid,
    input  sym_t          [  WORD_PTS-1:0]          i_pts,
    input  logic          [    FREQ_W-1:0]          i_freq,
    /* verilator lint_off UNUSEDSIGNAL */
    // the low bits of the step fall below the precision of the applied phase
    input  logic          [    STEP_W-1:0]          i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sym_tag_t      [ WORD_SYMS-1:0]          i_tags,
    input  logic          [   BEATS_W-1:0]          i_beats,
    input  logic                                    i_interp_en,
    output logic                                    o_valid,
    output sym_t          [  WORD_PTS-1:0]          o_pts,
    output sym_tag_t      [ WORD_SYMS-1:0]          o_tags,
    output logic          [   BEATS_W-1:0]          o_beats,
    output carrier_stat_t                           o_stat,
    output carrier_evt_t                            o_evt,
    output logic                                    o_known_valid,
    output logic          [ WORD_SYMS-1:0][Z_W-1:0] o_known_re,
    output logic          [ WORD_SYMS-1:0][Z_W-1:0] o_known_im,
    output logic          [ WORD_SYMS-1:0]          o_known,
    output logic                                    o_sof_any,
    output logic                                    o_sof_in_step,
    output logic          [WORD_IDX_W-1:0]          o_sof_at,
    output logic                                    o_adv_valid,
    output logic signed   [   SLOPE_W-1:0]          o_adv_slope
);

  localparam int PTS_PER_SYM = WORD_PTS / WORD_SYMS;
  localparam int ROWS = DELAY_WORDS / 2;
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int FILL_W = $clog2(DELAY_WORDS + 1);
  localparam int ROT_IN_W = 18;
  localparam int ROT_W = 22;
  localparam int PHASE_STAGES = 5;
  localparam logic [POS_W-1:0] POS_WORD = POS_W'(WORD_SYMS);
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(DELAY_WORDS);
  localparam logic [ROW_ADDR_W-1:0] LAST_ROW = ROW_ADDR_W'(ROWS - 1);

  typedef struct packed {
    sym_t [WORD_PTS-1:0]      pts;
    sym_tag_t [WORD_SYMS-1:0] tags;
    logic [BEATS_W-1:0]       beats;
    line_e [WORD_SYMS-1:0]    line;
    logic [WORD_SYMS-1:0]     upper;
    logic [SEQ_W-1:0]         entry;
    logic [SEQ_W-1:0]         entry_hi;
    logic [APPLIED_W-1:0]     applied;
    logic [APPLIED_W-1:0]     applied_freq;
  } line_word_t;

  localparam int LINE_WORD_W = $bits(line_word_t);

  // tag analysis and block sums
  logic                    s2_valid;
  line_word_t              s2_word;
  logic                    ref_valid;
  logic signed [SUM_W-1:0] ref_re;
  logic signed [SUM_W-1:0] ref_im;
  ref_meta_t               ref_meta;

  rdm_carrier_tag #(
      .WORD_PTS(WORD_PTS)
  ) u_tag (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_cfg   (i_frame_cfg),
      .i_valid       (i_valid),
      .i_pts         (i_pts),
      .i_tags        (i_tags),
      .i_beats       (i_beats),
      .i_freq        (i_freq),
      .i_step_top    (i_step[STEP_W-1-:STEP_TOP_W]),
      .i_interp_en   (i_interp_en),
      .o_valid       (s2_valid),
      .o_pts         (s2_word.pts),
      .o_tags        (s2_word.tags),
      .o_beats       (s2_word.beats),
      .o_line        (s2_word.line),
      .o_upper       (s2_word.upper),
      .o_entry       (s2_word.entry),
      .o_entry_hi    (s2_word.entry_hi),
      .o_applied     (s2_word.applied),
      .o_applied_freq(s2_word.applied_freq),
      .o_ref_valid   (ref_valid),
      .o_ref_re      (ref_re),
      .o_ref_im      (ref_im),
      .o_ref_meta    (ref_meta),
      .o_known_valid (o_known_valid),
      .o_known_re    (o_known_re),
      .o_known_im    (o_known_im),
      .o_known       (o_known),
      .o_sof_any     (o_sof_any),
      .o_sof_in_step (o_sof_in_step),
      .o_sof_at      (o_sof_at)
  );

  // references and their table
  logic       [SLOT_W-1:0] o1_slot  [2];
  ref_entry_t              o1_entry [2];
  logic                    gain_sat;

  rdm_carrier_ref u_ref (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_amp_target(i_cfg.amp_target),
      .i_ref_valid (ref_valid),
      .i_ref_re    (ref_re),
      .i_ref_im    (ref_im),
      .i_ref_meta  (ref_meta),
      .i_read_slot (o1_slot),
      .o_entry     (o1_entry),
      .o_stat      (o_stat),
      .o_gain_sat  (gain_sat),
      .o_adv_valid (o_adv_valid),
      .o_adv_slope (o_adv_slope)
  );

  // delay line
  logic                           dl_odd_r;
  logic       [   ROW_ADDR_W-1:0] dl_row_r;
  logic       [       FILL_W-1:0] dl_fill_r;
  line_word_t                     dl_even_r;
  logic       [2*LINE_WORD_W-1:0] dl_rdata;
  logic                           dl_full;
  logic                           rd_valid_r;
  logic                           rd_odd_r;
  line_word_t                     dl_high_r;

  assign dl_full = dl_fill_r == FILL_FULL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_odd_r   <= 1'b0;
      dl_row_r   <= '0;
      dl_fill_r  <= '0;
      rd_valid_r <= 1'b0;
      rd_odd_r   <= 1'b0;
    end else begin
      rd_valid_r <= s2_valid && dl_full;
      rd_odd_r   <= dl_odd_r;
      if (s2_valid) begin
        dl_odd_r <= !dl_odd_r;
        if (!dl_full) begin
          dl_fill_r <= dl_fill_r + FILL_W'(1'b1);
        end
        if (dl_odd_r) begin
          dl_row_r <= dl_row_r == LAST_ROW ? '0 : dl_row_r + ROW_ADDR_W'(1'b1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid && !dl_odd_r) begin
      dl_even_r <= s2_word;
    end
    if (rd_valid_r && !rd_odd_r) begin
      dl_high_r <= dl_rdata[2*LINE_WORD_W-1:LINE_WORD_W];
    end
  end

  rdm_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(2 * LINE_WORD_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_en   (s2_valid),
      .i_we   (dl_odd_r),
      .i_addr (dl_row_r),
      .i_wdata({s2_word, dl_even_r}),
      .o_rdata(dl_rdata)
  );

  // output word and table read
  logic                   o1_valid_r;
  line_word_t             o1_word_r;
  logic       [POS_W-1:0] o1_pos_r;
  logic       [POS_W-1:0] out_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o1_valid_r <= 1'b0;
      out_pos_r  <= '0;
    end else begin
      o1_valid_r <= rd_valid_r;
      if (rd_valid_r) begin
        out_pos_r <= out_pos_r + POS_WORD;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o1_word_r <= rd_odd_r ? dl_high_r : dl_rdata[LINE_WORD_W-1:0];
    o1_pos_r  <= out_pos_r;
  end

  logic [WORD_SYMS-1:0][PHASE16_W-1:0] anchor_phase;
  logic [WORD_SYMS-1:0][    POS_W-1:0] anchor_center;
  logic [WORD_SYMS-1:0][  SLOPE_W-1:0] line_slope;
  logic [WORD_SYMS-1:0][   GAIN_W-1:0] line_gain;
  logic [WORD_SYMS-1:0]                line_miss;

  assign o1_slot[0] = o1_word_r.entry[SLOT_W-1:0];
  assign o1_slot[1] = o1_word_r.entry_hi[SLOT_W-1:0];

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      logic upper;
      logic slope_ok;
      upper = o1_word_r.upper[s];
      anchor_phase[s] = upper ? o1_entry[1].phase : o1_entry[0].phase;
      anchor_center[s] = upper ? o1_entry[1].center : o1_entry[0].center;
      line_gain[s] = !i_cfg.amp_enable ? UNITY_GAIN : upper ? o1_entry[1].gain : o1_entry[0].gain;
      if (o1_word_r.line[s] == LINE_FWD) begin
        slope_ok = upper ? o1_entry[1].fwd_ok : o1_entry[0].fwd_ok;
        line_slope[s] = !slope_ok ? '0 : upper ? unsigned'(o1_entry[1].fwd) : unsigned'(o1_entry[0].fwd);
      end else begin
        slope_ok = upper ? o1_entry[1].back_ok : o1_entry[0].back_ok;
        line_slope[s] = !slope_ok ? '0 : upper ? unsigned'(o1_entry[1].back) : unsigned'(o1_entry[0].back);
      end
      line_miss[s] = !slope_ok && o1_word_r.tags[s].field == FLD_DATA;
    end
  end

  // symbol phases
  logic     [PHASE_STAGES-1:0]                ph_valid_r;
  sym_t     [    WORD_PTS-1:0]                ph_pts_r    [PHASE_STAGES];
  sym_tag_t [   WORD_SYMS-1:0]                ph_tags_r   [PHASE_STAGES];
  logic     [     BEATS_W-1:0]                ph_beats_r  [PHASE_STAGES];
  logic     [   WORD_SYMS-1:0]                ph_hold_r   [PHASE_STAGES];
  logic     [   WORD_SYMS-1:0][   GAIN_W-1:0] ph_gain_r   [PHASE_STAGES];
  logic     [PHASE_STAGES-1:0]                ph_miss_r;
  logic     [PHASE_STAGES-1:0]                ph_enable_r;
  logic     [   WORD_SYMS-1:0][PHASE16_W-1:0] ph_anchor_r [PHASE_STAGES];
  logic     [   WORD_SYMS-1:0][  SLOPE_W-1:0] ph_slope_r  [PHASE_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ph_valid_r <= '0;
    end else begin
      ph_valid_r <= {ph_valid_r[PHASE_STAGES-2:0], o1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    ph_pts_r[0]    <= o1_word_r.pts;
    ph_tags_r[0]   <= o1_word_r.tags;
    ph_beats_r[0]  <= o1_word_r.beats;
    ph_gain_r[0]   <= line_gain;
    ph_miss_r[0]   <= |line_miss;
    ph_enable_r[0] <= i_cfg.ff_enable;
    ph_anchor_r[0] <= anchor_phase;
    ph_slope_r[0]  <= line_slope;
    for (int s = 0; s < WORD_SYMS; s++) begin
      ph_hold_r[0][s] <= o1_word_r.line[s] == LINE_HOLD;
    end
    for (int m = 1; m < PHASE_STAGES; m++) begin
      ph_pts_r[m]    <= ph_pts_r[m-1];
      ph_tags_r[m]   <= ph_tags_r[m-1];
      ph_beats_r[m]  <= ph_beats_r[m-1];
      ph_hold_r[m]   <= ph_hold_r[m-1];
      ph_gain_r[m]   <= ph_gain_r[m-1];
      ph_miss_r[m]   <= ph_miss_r[m-1];
      ph_enable_r[m] <= ph_enable_r[m-1];
      ph_anchor_r[m] <= ph_anchor_r[m-1];
      ph_slope_r[m]  <= ph_slope_r[m-1];
    end
  end

  // applied phase of every on-time point, removed from the line
  localparam logic [APPLIED_W-1:0] ROUND_HALF = 32'h0000_8000;

  logic [WORD_SYMS-1:0][APPLIED_W-1:0] twice_freq_r;
  logic [APPLIED_W-1:0]                ap_word_r;
  logic [APPLIED_W-1:0]                ap_freq_r;
  logic [WORD_SYMS-1:0][APPLIED_W-1:0] ap_round_r;
  logic [WORD_SYMS-1:0][APPLIED_W-1:0] ap_mid_step_r;
  logic [WORD_SYMS-1:0][APPLIED_W-1:0] ap_mid_step_d_r;

  always_ff @(posedge i_clk) begin
    logic [APPLIED_W-1:0] f;
    f = o1_word_r.applied_freq;
    twice_freq_r[0] <= '0;
    twice_freq_r[1] <= f << 1;
    twice_freq_r[2] <= f << 2;
    twice_freq_r[3] <= (f << 2) + (f << 1);
    twice_freq_r[4] <= f << 3;
    twice_freq_r[5] <= (f << 3) + (f << 1);
    twice_freq_r[6] <= (f << 3) + (f << 2);
    twice_freq_r[7] <= (f << 4) - (f << 1);
    ap_word_r <= o1_word_r.applied;
    ap_freq_r <= f;
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      ap_round_r[s]    <= ROUND_HALF - ap_word_r - twice_freq_r[s];
      ap_mid_step_r[s] <= ph_slope_r[0][s] - ap_freq_r;
    end
    ap_mid_step_d_r <= ap_mid_step_r;
  end

  // offset from the anchor in half-symbols
  logic signed [15:0] offset_r[WORD_SYMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      offset_r[s] <= signed'(POS_W'({o1_pos_r + POS_W'(unsigned'(s)), 1'b0}) - anchor_center[s]);
    end
  end

  // slope times offset, split in two 16-bit products
  logic        [WORD_SYMS-1:0][15:0] prod_high_r;
  logic signed [         32:0]       prod_low_r  [WORD_SYMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      prod_high_r[s] <= ph_slope_r[0][s][31:16] * unsigned'(offset_r[s]);
      prod_low_r[s]  <= 33'(signed'({1'b0, ph_slope_r[0][s][15:0]})) * 33'(offset_r[s]);
    end
  end

  logic [WORD_SYMS-1:0][31:0] ramp_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      ramp_r[s] <= {prod_high_r[s], 16'd0} + prod_low_r[s][31:0] + ap_round_r[s];
    end
  end

  logic [WORD_SYMS-1:0][15:0] theta_r;
  logic [WORD_SYMS-1:0][31:0] ramp_mid_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      theta_r[s]    <= ph_anchor_r[2][s] + ramp_r[s][31:16];
      ramp_mid_r[s] <= ramp_r[s] + ap_mid_step_d_r[s];
    end
  end

  logic [WORD_SYMS-1:0][15:0] theta_d_r;
  logic [WORD_SYMS-1:0][15:0] theta_mid_r;

  always_ff @(posedge i_clk) begin
    theta_d_r <= theta_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      theta_mid_r[s] <= ph_anchor_r[3][s] + ramp_mid_r[s][31:16];
    end
  end

  // hold across symbols outside a frame
  logic                                 hd_valid;
  sym_t     [ WORD_PTS-1:0]             hd_pts;
  sym_tag_t [WORD_SYMS-1:0]             hd_tags;
  logic     [  BEATS_W-1:0]             hd_beats;
  logic     [WORD_SYMS-1:0]             hd_hold;
  logic     [WORD_SYMS-1:0][GAIN_W-1:0] hd_gain;
  logic                                 hd_miss;
  logic                                 hd_enable;

  assign hd_valid  = ph_valid_r[PHASE_STAGES-1];
  assign hd_pts    = ph_pts_r[PHASE_STAGES-1];
  assign hd_tags   = ph_tags_r[PHASE_STAGES-1];
  assign hd_beats  = ph_beats_r[PHASE_STAGES-1];
  assign hd_hold   = ph_hold_r[PHASE_STAGES-1];
  assign hd_gain   = ph_gain_r[PHASE_STAGES-1];
  assign hd_miss   = ph_miss_r[PHASE_STAGES-1];
  assign hd_enable = ph_enable_r[PHASE_STAGES-1];

  logic [         15:0]       last_theta_r;
  logic [         15:0]       last_theta_mid_r;
  logic [   GAIN_W-1:0]       last_gain_r;
  logic [WORD_SYMS-1:0][15:0] use_theta;
  logic [WORD_SYMS-1:0][15:0] use_theta_mid;
  logic [WORD_SYMS-1:0][15:0] use_gain;

  always_comb begin
    logic [      15:0] theta;
    logic [      15:0] theta_mid;
    logic [GAIN_W-1:0] gain;
    theta     = last_theta_r;
    theta_mid = last_theta_mid_r;
    gain      = last_gain_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (!hd_hold[s]) begin
        theta     = theta_d_r[s];
        theta_mid = theta_mid_r[s];
        gain      = hd_gain[s];
      end
      use_theta[s]     = hd_enable ? theta : '0;
      use_theta_mid[s] = hd_enable ? theta_mid : '0;
      use_gain[s]      = hd_enable ? gain : UNITY_GAIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_theta_r     <= '0;
      last_theta_mid_r <= '0;
      last_gain_r      <= UNITY_GAIN;
    end else if (hd_valid) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (!hd_hold[s]) begin
          last_theta_r     <= theta_d_r[s];
          last_theta_mid_r <= theta_mid_r[s];
          last_gain_r      <= hd_gain[s];
        end
      end
    end
  end

  // scale every rail by its gain
  logic                              sc_valid_r;
  logic signed [         32:0]       sc_re_r    [WORD_PTS];
  logic signed [         32:0]       sc_im_r    [WORD_PTS];
  logic        [ WORD_PTS-1:0][15:0] sc_angle_r;
  sym_tag_t    [WORD_SYMS-1:0]       sc_tags_r;
  logic        [  BEATS_W-1:0]       sc_beats_r;
  logic                              sc_miss_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_valid_r <= 1'b0;
    end else begin
      sc_valid_r <= hd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < WORD_PTS; p++) begin
      logic signed [16:0] gain;
      gain = $signed({1'b0, use_gain[p/PTS_PER_SYM]});
      sc_re_r[p] <= 33'(hd_pts[p].re) * 33'(gain);
      sc_im_r[p] <= 33'(hd_pts[p].im) * 33'(gain);
      sc_angle_r[p] <= (p % PTS_PER_SYM == 0) ? -use_theta[p/PTS_PER_SYM]
                                              : -use_theta_mid[p/PTS_PER_SYM];
    end
    sc_tags_r  <= hd_tags;
    sc_beats_r <= hd_beats;
    sc_miss_r  <= hd_miss;
  end

  // round and saturate to the cordic input
  localparam logic signed [ROT_IN_W-1:0] ROT_IN_MAX = signed'({1'b0, {(ROT_IN_W - 1) {1'b1}}});
  localparam logic signed [ROT_IN_W-1:0] ROT_IN_MIN = signed'({1'b1, {(ROT_IN_W - 1) {1'b0}}});

  logic                              rt_valid_r;
  logic signed [ ROT_IN_W-1:0]       rt_re_r     [WORD_PTS];
  logic signed [ ROT_IN_W-1:0]       rt_im_r     [WORD_PTS];
  logic        [ WORD_PTS-1:0]       rt_re_sat_r;
  logic        [ WORD_PTS-1:0]       rt_im_sat_r;
  logic        [ WORD_PTS-1:0][15:0] rt_angle_r;
  sym_tag_t    [WORD_SYMS-1:0]       rt_tags_r;
  logic        [  BEATS_W-1:0]       rt_beats_r;
  logic                              rt_miss_r;

  logic signed [         21:0]       scaled_re   [WORD_PTS];
  logic signed [         21:0]       scaled_im   [WORD_PTS];

  always_comb begin
    for (int p = 0; p < WORD_PTS; p++) begin
      scaled_re[p] = 22'((34'(sc_re_r[p]) + 34'sd2048) >>> 12);
      scaled_im[p] = 22'((34'(sc_im_r[p]) + 34'sd2048) >>> 12);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_valid_r <= 1'b0;
    end else begin
      rt_valid_r <= sc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < WORD_PTS; p++) begin
      rt_re_sat_r[p] <= scaled_re[p] > 22'(ROT_IN_MAX) || scaled_re[p] < 22'(ROT_IN_MIN);
      rt_im_sat_r[p] <= scaled_im[p] > 22'(ROT_IN_MAX) || scaled_im[p] < 22'(ROT_IN_MIN);
      rt_re_r[p] <= scaled_re[p] > 22'(ROT_IN_MAX) ? ROT_IN_MAX
                  : scaled_re[p] < 22'(ROT_IN_MIN) ? ROT_IN_MIN : signed'(scaled_re[p][ROT_IN_W-1:0]);
      rt_im_r[p] <= scaled_im[p] > 22'(ROT_IN_MAX) ? ROT_IN_MAX
                  : scaled_im[p] < 22'(ROT_IN_MIN) ? ROT_IN_MIN : signed'(scaled_im[p][ROT_IN_W-1:0]);
    end
    rt_angle_r <= sc_angle_r;
    rt_tags_r  <= sc_tags_r;
    rt_beats_r <= sc_beats_r;
    rt_miss_r  <= sc_miss_r;
  end

  // derotation
  logic signed [   ROT_W-1:0] cr_x     [WORD_PTS];
  logic signed [   ROT_W-1:0] cr_y     [WORD_PTS];
  logic        [WORD_PTS-1:0] cr_valid;

  for (genvar p = 0; p < WORD_PTS; p++) begin : g_rotate
    logic [17:0] residual_unused;

    rdm_carrier_cordic #(
        .VECTORING(1'b0),
        .DATA_W   (ROT_IN_W),
        .GUARD    (2),
        .WORK_W   (ROT_W),
        .ITERS    (CORDIC_ITERS)
    ) u_rotate (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(rt_valid_r),
        .i_x    (rt_re_r[p]),
        .i_y    (rt_im_r[p]),
        .i_angle(rt_angle_r[p]),
        .o_x    (cr_x[p]),
        .o_y    (cr_y[p]),
        .o_angle(residual_unused),
        .o_valid(cr_valid[p])
    );
  end

  // sideband alongside the rotation
  sym_tag_t [ WORD_SYMS-1:0] cr_tags_r  [CORDIC_LAT];
  logic     [   BEATS_W-1:0] cr_beats_r [CORDIC_LAT];
  logic     [CORDIC_LAT-1:0] cr_miss_r;
  logic     [  WORD_PTS-1:0] cr_re_sat_r[CORDIC_LAT];
  logic     [  WORD_PTS-1:0] cr_im_sat_r[CORDIC_LAT];

  always_ff @(posedge i_clk) begin
    cr_tags_r[0]   <= rt_tags_r;
    cr_beats_r[0]  <= rt_beats_r;
    cr_miss_r[0]   <= rt_miss_r;
    cr_re_sat_r[0] <= rt_re_sat_r;
    cr_im_sat_r[0] <= rt_im_sat_r;
    for (int m = 1; m < CORDIC_LAT; m++) begin
      cr_tags_r[m]   <= cr_tags_r[m-1];
      cr_beats_r[m]  <= cr_beats_r[m-1];
      cr_miss_r[m]   <= cr_miss_r[m-1];
      cr_re_sat_r[m] <= cr_re_sat_r[m-1];
      cr_im_sat_r[m] <= cr_im_sat_r[m-1];
    end
  end

  // output rounding

  logic [WORD_PTS-1:0] out_re_sat;
  logic [WORD_PTS-1:0] out_im_sat;
  sym_t [WORD_PTS-1:0] out_pts;
  logic [         5:0] sat_count;

  localparam logic signed [ROT_W-1:0] OUT_MAX = ROT_W'(16'sh7fff);
  localparam logic signed [ROT_W-1:0] OUT_MIN = ROT_W'(16'sh8000);

  logic signed [ROT_W-1:0] rounded_re[WORD_PTS];
  logic signed [ROT_W-1:0] rounded_im[WORD_PTS];

  always_comb begin
    sat_count = '0;
    for (int p = 0; p < WORD_PTS; p++) begin
      rounded_re[p] = (cr_x[p] + ROT_W'(3'sd2)) >>> 2;
      rounded_im[p] = (cr_y[p] + ROT_W'(3'sd2)) >>> 2;
      out_re_sat[p] = rounded_re[p] > OUT_MAX || rounded_re[p] < OUT_MIN;
      out_im_sat[p] = rounded_im[p] > OUT_MAX || rounded_im[p] < OUT_MIN;
      out_pts[p].re  = rounded_re[p] > OUT_MAX ? 16'sh7fff
                     : rounded_re[p] < OUT_MIN ? 16'sh8000 : signed'(rounded_re[p][SYM_W-1:0]);
      out_pts[p].im  = rounded_im[p] > OUT_MAX ? 16'sh7fff
                     : rounded_im[p] < OUT_MIN ? 16'sh8000 : signed'(rounded_im[p][SYM_W-1:0]);
      sat_count = sat_count + 6'(out_re_sat[p] || cr_re_sat_r[CORDIC_LAT-1][p])
                + 6'(out_im_sat[p] || cr_im_sat_r[CORDIC_LAT-1][p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_evt   <= '0;
    end else begin
      o_valid        <= cr_valid[0];
      o_evt.rot_sat  <= (cr_valid[0] ? sat_count : '0) + EVT_W'(gain_sat);
      o_evt.ref_miss <= cr_valid[0] && cr_miss_r[CORDIC_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_pts   <= out_pts;
    o_tags  <= cr_tags_r[CORDIC_LAT-1];
    o_beats <= cr_beats_r[CORDIC_LAT-1];
  end

`ifndef SYNTHESIS
  // the entries read by an output word are written and not yet reused
  function automatic logic entries_live();
    entries_live = 1'b1;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (o1_word_r.line[s] != LINE_HOLD
          && o1_entry[o1_word_r.upper[s]].seq
             != (o1_word_r.upper[s] ? o1_word_r.entry_hi : o1_word_r.entry)) begin
        entries_live = 1'b0;
      end
    end
  endfunction

  a_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o1_valid_r |-> entries_live());

  // the rotation lanes run in step
  a_rotate_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cr_valid == '0 || cr_valid == '1);

  // the delay line is read and written on alternate words
  a_delay_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid |=> dl_odd_r != $past(
      dl_odd_r
  ));
`endif

endmodule
