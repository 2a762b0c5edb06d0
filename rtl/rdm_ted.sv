module rdm_ted
  import rdm_pkg::*;
#(
    parameter  int LANES   = GW_LANES,
    localparam int BASE_W  = $clog2(LANES),
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  ted_cfg_t                        i_cfg,
    input  logic                            i_hold,
    input  dropout_t                        i_dropout,
    input  logic                            i_valid,
    input  logic        [      COUNT_W-1:0] i_count,
    input  logic                            i_parity,
    input  sym_t        [        LANES-1:0] i_pts,
    input  logic signed [CORR_W+BASE_W+5:0] i_wsum,
    output logic signed [       CORR_W-1:0] o_corr,
    output ted_stat_t                       o_stat,
    output ted_evt_t                        o_evt
);

  localparam int SYMS = LANES / 2;
  localparam int NUM_W = $clog2(SYMS + 1);
  localparam int GROUPS = LANES / 4;
  localparam int DIFF_W = SYM_W + 1;
  localparam int PROD_W = SYM_W + DIFF_W;
  localparam int GSUM_W = PROD_W + 3;
  localparam int ESUM_W = GSUM_W + 2;
  localparam int AVG_SHIFT = 10;
  localparam int RECIP_FRAC = 12;
  localparam int RECIP_W = RECIP_FRAC + 1;
  localparam int ERR_SHIFT = AVG_SHIFT + RECIP_FRAC;
  localparam int ERR_W = ESUM_W - AVG_SHIFT;
  localparam int SMOOTH = 32 / LANES;
  localparam int SMOOTH_SHIFT = $clog2(SMOOTH);
  localparam logic [6:0] KP_SHIFT_ADD = 7'(SMOOTH_SHIFT);
  localparam int PSUM_W = ERR_W + SMOOTH_SHIFT;
  localparam int MACC_W = ESUM_W + RECIP_W + SMOOTH_SHIFT + 2;
  localparam int MANT_W = 16;
  localparam int GPROD_W = PSUM_W + MANT_W + 1;
  localparam int GAIN_UP = 32;
  localparam int WIDE_W = GPROD_W + GAIN_UP;
  localparam int ACC_W = 50;
  localparam int INT_FRAC = 16;
  localparam int WSUM_W = CORR_W + BASE_W + 6;
  localparam int CSUM_W = WSUM_W + 3;
  localparam int SD_DIGITS = 3;
  localparam int SQ_W = 2 * SYM_W;
  localparam int ESQ_W = SQ_W + 3;
  localparam int EVEC_W = ESQ_W + 2;
  localparam int LOCK_ACC_W = EVEC_W + 16;
  localparam int NORM_W = 15;
  localparam int SHIFT_W = $clog2(LOCK_ACC_W);
  localparam int RATIO_W = 16;
  localparam logic [COUNT_W-1:0] COUNT_ONE = 1;
  localparam logic [COUNT_W-1:0] COUNT_TWO = 2;

  localparam logic signed [ERR_W-1:0] ERR_MAX = ERR_W'(SYMS) <<< (2 * SYM_W - AVG_SHIFT);
  localparam logic signed [MACC_W-1:0] ERR_ROUND = MACC_W'(1) <<< (ERR_SHIFT - 1);
  localparam logic [RECIP_W-1:0] RECIP_ONE = RECIP_W'(1) <<< RECIP_FRAC;
  localparam int WCOUNT_MAX = SMOOTH * SYMS;
  localparam int WCOUNT_W = $clog2(WCOUNT_MAX + 1);
  localparam int FILL_W = $clog2(SMOOTH + 1);
  localparam int RATE_FRAC = 16;
  localparam int RATE_W = RATE_FRAC + 1;
  localparam int RATE_DROP = RATE_FRAC - RECIP_FRAC;
  localparam int SCALE_W = RATE_W + FILL_W;
  localparam logic [RATE_W-1:0] RATE_ONE = RATE_W'(1) <<< RATE_FRAC;
  localparam logic [SCALE_W-1:0] RATE_ROUND = SCALE_W'(1) <<< (RATE_DROP - 1);
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(SMOOTH - 1);
  localparam logic [FILL_W-1:0] FILL_ONE = 1;
  localparam logic [WCOUNT_W-1:0] WCOUNT_LIMIT = WCOUNT_W'(WCOUNT_MAX);

  // round(2^16 / n) for the count of a moving-sum window
  function automatic logic [RATE_W-1:0] recip(input logic [WCOUNT_W-1:0] count);
    case (int'(count))
      2: return RATE_W'(32768);
      3: return RATE_W'(21845);
      4: return RATE_W'(16384);
      5: return RATE_W'(13107);
      6: return RATE_W'(10923);
      7: return RATE_W'(9362);
      8: return RATE_W'(8192);
      9: return RATE_W'(7282);
      10: return RATE_W'(6554);
      11: return RATE_W'(5958);
      12: return RATE_W'(5461);
      13: return RATE_W'(5041);
      14: return RATE_W'(4681);
      15: return RATE_W'(4369);
      16: return RATE_W'(4096);
      default: return RATE_ONE;
    endcase
  endfunction
  localparam logic signed [WIDE_W-1:0] ACC_MAX = (WIDE_W'(1) <<< (ACC_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] ACC_MIN = -(WIDE_W'(1) <<< (ACC_W - 1));
  localparam logic signed [CSUM_W-1:0] CORR_MAX = (CSUM_W'(1) <<< (CORR_W - 1)) - 1;
  localparam logic signed [CSUM_W-1:0] CORR_MIN = -(CSUM_W'(1) <<< (CORR_W - 1));

  typedef struct packed {
    logic                    saturated;
    logic signed [ACC_W-1:0] value;
  } acc_t;

  function automatic acc_t sat_acc(input logic signed [WIDE_W-1:0] value);
    acc_t result;
    result.saturated = 1'b1;
    if (value > ACC_MAX) begin
      result.value = ACC_MAX[ACC_W-1:0];
    end else if (value < ACC_MIN) begin
      result.value = ACC_MIN[ACC_W-1:0];
    end else begin
      result.value = $signed(value[ACC_W-1:0]);
      result.saturated = 1'b0;
    end
    return result;
  endfunction

  // symbol operands and carried interpolants
  sym_t carry_on_r;
  sym_t carry_mid_r;
  logic have_on_r;
  logic [LANES-1:0] in_vec;
  logic [LANES-1:0] on_time;
  logic [LANES-1:0] take;
  sym_t [LANES-1:0] mid_pt;
  sym_t [LANES-1:0] prev_pt;
  logic [COUNT_W-1:0] last_idx;
  logic last_on;
  logic vec_has_on;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      in_vec[j] = COUNT_W'(unsigned'(j)) < i_count;
      on_time[j] = in_vec[j] && (j[0] == i_parity);
      take[j] = on_time[j] && ((j >= 2) || have_on_r);
      mid_pt[j] = (j >= 1) ? i_pts[(j+LANES-1)%LANES] : carry_mid_r;
      prev_pt[j] = (j >= 2) ? i_pts[(j+LANES-2)%LANES] : carry_on_r;
    end
  end

  assign last_idx = i_count - COUNT_ONE;
  assign last_on = last_idx[0] == i_parity;
  assign vec_has_on = (i_count >= COUNT_TWO) || ((i_count == COUNT_ONE) && !i_parity);

  // no symbol error is formed across a dropout
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_dropout.active) begin
      have_on_r <= 1'b0;
    end else if (i_valid && vec_has_on) begin
      have_on_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && (i_count != '0)) begin
      if (last_on) begin
        carry_on_r <= i_pts[last_idx[BASE_W-1:0]];
        if (i_count >= COUNT_TWO) carry_mid_r <= i_pts[BASE_W'(last_idx-COUNT_ONE)];
      end else begin
        carry_mid_r <= i_pts[last_idx[BASE_W-1:0]];
        if (i_count >= COUNT_TWO) carry_on_r <= i_pts[BASE_W'(last_idx-COUNT_ONE)];
      end
    end
  end

  // stage 1: operands
  logic valid1_r;
  logic [LANES-1:0] take1_r;
  logic [LANES-1:0] on1_r;
  logic [LANES-1:0] mid1_r;
  sym_t [LANES-1:0] mid1_pt_r;
  sym_t [LANES-1:0] pts1_r;
  logic signed [DIFF_W-1:0] diff_re1_r[LANES];
  logic signed [DIFF_W-1:0] diff_im1_r[LANES];
  logic [NUM_W-1:0] num1;

  always_comb begin
    num1 = '0;
    for (int j = 0; j < LANES; j++) num1 = num1 + NUM_W'(take[j]);
  end

  logic [NUM_W-1:0] num1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    take1_r <= take & {LANES{i_valid}};
    on1_r   <= on_time & {LANES{i_valid}};
    mid1_r  <= in_vec & ~on_time & {LANES{i_valid}};
    num1_r  <= num1;
    for (int j = 0; j < LANES; j++) begin
      mid1_pt_r[j] <= mid_pt[j];
      pts1_r[j] <= i_pts[j];
      diff_re1_r[j] <= DIFF_W'(prev_pt[j].re) - DIFF_W'(i_pts[j].re);
      diff_im1_r[j] <= DIFF_W'(prev_pt[j].im) - DIFF_W'(i_pts[j].im);
    end
  end

  // stage 2: products
  logic valid2_r;
  logic [NUM_W-1:0] num2_r;
  logic signed [PROD_W-1:0] prod_re2_r[LANES];
  logic signed [PROD_W-1:0] prod_im2_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    num2_r <= num1_r;
    for (int j = 0; j < LANES; j++) begin
      if (take1_r[j]) begin
        prod_re2_r[j] <= PROD_W'(mid1_pt_r[j].re) * PROD_W'(diff_re1_r[j]);
        prod_im2_r[j] <= PROD_W'(mid1_pt_r[j].im) * PROD_W'(diff_im1_r[j]);
      end else begin
        prod_re2_r[j] <= '0;
        prod_im2_r[j] <= '0;
      end
    end
  end

  // stage 3: partial sums
  logic valid3_r;
  logic [NUM_W-1:0] num3_r;
  logic signed [GSUM_W-1:0] group3_r[GROUPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    num3_r <= num2_r;
    for (int g = 0; g < GROUPS; g++) begin
      group3_r[g] <= GSUM_W'(prod_re2_r[4*g]) + GSUM_W'(prod_im2_r[4*g])
          + GSUM_W'(prod_re2_r[4*g+1]) + GSUM_W'(prod_im2_r[4*g+1])
          + GSUM_W'(prod_re2_r[4*g+2]) + GSUM_W'(prod_im2_r[4*g+2])
          + GSUM_W'(prod_re2_r[4*g+3]) + GSUM_W'(prod_im2_r[4*g+3]);
    end
  end

  // stage 4: vector sum and the scale of its average
  // The average divides by the mean count of the moving-sum window, not by the count of the
  // vector. A per-vector divide weights the symbols of a short vector more heavily, and in the
  // telemetry build that folds detector self-noise into the loop band.
  logic valid4_r;
  logic signed [ESUM_W-1:0] esum;
  logic signed [ESUM_W-1:0] esum4_r;
  logic [RECIP_W-1:0] scale4_r;
  logic [NUM_W-1:0] count_hist_r[SMOOTH-1];
  logic [WCOUNT_W-1:0] count_sum_r;
  logic [FILL_W-1:0] fill_r;
  logic [WCOUNT_W-1:0] window_count;
  logic [FILL_W-1:0] window_fill;
  logic [SCALE_W-1:0] window_scale;
  logic count_enter;

  always_comb begin
    esum = '0;
    for (int g = 0; g < GROUPS; g++) esum = esum + ESUM_W'(group3_r[g]);
  end

  assign count_enter  = valid3_r && (num3_r != '0);
  assign window_count = count_sum_r + WCOUNT_W'(num3_r);
  assign window_fill  = fill_r + FILL_ONE;
  assign window_scale = SCALE_W'(window_fill) * SCALE_W'(recip(window_count)) + RATE_ROUND;

  // counts of the moving-sum window, cleared with its history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg.clear || i_dropout.active) begin
      count_sum_r <= '0;
      fill_r <= '0;
      for (int k = 0; k < SMOOTH - 1; k++) count_hist_r[k] <= '0;
    end else if (count_enter) begin
      count_sum_r <= count_sum_r + WCOUNT_W'(num3_r) - WCOUNT_W'(count_hist_r[SMOOTH-2]);
      if (fill_r != FILL_FULL) fill_r <= fill_r + FILL_ONE;
      count_hist_r[0] <= num3_r;
      for (int k = 1; k < SMOOTH - 1; k++) count_hist_r[k] <= count_hist_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid4_r <= 1'b0;
    end else begin
      valid4_r <= count_enter;
    end
  end

  always_ff @(posedge i_clk) begin
    esum4_r  <= esum;
    scale4_r <= i_cfg.average ? RECIP_W'(window_scale >> RATE_DROP) : RECIP_ONE;
  end

  // stage 5: rounded vector error
  // The sum form scales by exactly one, so both forms share the product. The moving-sum terms
  // enter each product tree as multiples of 2^ERR_SHIFT, which leaves the rounding unchanged and
  // keeps a separate carry-propagate add out of this stage.
  logic valid5_r;
  logic signed [ERR_W-1:0] err5_r;
  logic signed [ERR_W-1:0] esum_rounded;
  logic signed [PSUM_W-1:0] psum_next;
  logic signed [PSUM_W-1:0] hist_sum_next;

  function automatic logic signed [PSUM_W-1:0] scaled_error(
      input logic signed [ESUM_W-1:0] sum, input logic [RECIP_W-1:0] scale,
      input logic signed [PSUM_W-1:0] plus, input logic signed [PSUM_W-1:0] minus);
    logic signed [MACC_W-1:0] total;
    total = MACC_W'(sum) * MACC_W'($signed({1'b0, scale})) + ERR_ROUND +
        (MACC_W'(plus) <<< ERR_SHIFT) - (MACC_W'(minus) <<< ERR_SHIFT);
    return PSUM_W'(total >>> ERR_SHIFT);
  endfunction

  // proportional moving sum over 32 samples
  // With few symbols per vector c jumps with the detector self-noise, and an instant on a lane
  // boundary then moves to the next vector whenever c is large, which turns the jumps into a
  // phase drift that depends on the lane alignment. The sum removes most of the jumps.
  logic signed [PSUM_W-1:0] psum5_r;
  logic signed [PSUM_W-1:0] hist_sum_r;
  logic signed [ERR_W-1:0] hist_r[SMOOTH-1];

  assign esum_rounded = ERR_W'(scaled_error(esum4_r, scale4_r, '0, '0));
  assign psum_next = scaled_error(esum4_r, scale4_r, hist_sum_r, '0);
  assign hist_sum_next = scaled_error(esum4_r, scale4_r, hist_sum_r, PSUM_W'(hist_r[SMOOTH-2]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg.clear || i_dropout.active) begin
      hist_sum_r <= '0;
      for (int k = 0; k < SMOOTH - 1; k++) hist_r[k] <= '0;
    end else if (valid4_r) begin
      hist_sum_r <= hist_sum_next;
      hist_r[0]  <= esum_rounded;
      for (int k = 1; k < SMOOTH - 1; k++) hist_r[k] <= hist_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    psum5_r <= psum_next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid5_r <= 1'b0;
    end else begin
      valid5_r <= valid4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    err5_r <= esum_rounded;
  end

  // stage 6: gain mantissas
  logic valid6_r;
  logic signed [GPROD_W-1:0] kp_prod6_r;
  logic signed [GPROD_W-1:0] ki_prod6_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid6_r <= 1'b0;
    end else begin
      valid6_r <= valid5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    kp_prod6_r <= GPROD_W'(psum5_r) * GPROD_W'($signed({1'b0, i_cfg.kp_mant}));
    ki_prod6_r <= GPROD_W'(err5_r) * GPROD_W'($signed({1'b0, i_cfg.ki_mant}));
  end

  // stage 7: exponent shifts
  logic valid7_r;
  acc_t prop7_r;
  acc_t integ_step7_r;
  logic signed [WIDE_W-1:0] kp_wide;
  logic signed [WIDE_W-1:0] ki_wide;

  assign kp_wide = $signed({kp_prod6_r, {GAIN_UP{1'b0}}}) >>> (7'(i_cfg.kp_exp) + KP_SHIFT_ADD);
  assign ki_wide = $signed({ki_prod6_r, {GAIN_UP{1'b0}}}) >>> i_cfg.ki_exp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid7_r <= 1'b0;
    end else begin
      valid7_r <= valid6_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prop7_r <= sat_acc(kp_wide);
    integ_step7_r <= sat_acc(ki_wide);
  end

  // stage 8: proportional value and integrator
  logic signed [ACC_W-1:0] prop_r;
  logic signed [ACC_W-1:0] integ_r;
  acc_t integ_sum;
  logic update;
  logic hold;
  logic loop_sat_r;

  assign integ_sum = sat_acc(WIDE_W'(integ_r) + WIDE_W'($signed(integ_step7_r.value)));
  assign hold = i_cfg.hold || i_hold || i_dropout.active;
  assign update = valid7_r && !hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg.clear) begin
      prop_r  <= '0;
      integ_r <= '0;
    end else if (valid7_r || i_dropout.start) begin
      if (hold) begin
        prop_r <= '0;
      end else begin
        prop_r  <= prop7_r.value;
        integ_r <= integ_sum.value;
      end
    end
  end

  // stage 9: compensated correction
  logic signed [CSUM_W-1:0] comp_terms;
  logic signed [CSUM_W-1:0] corr_full;
  // the low bits are dropped by the floor division into correction units
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ACC_W:0] loop_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    comp_terms = '0;
    for (int d = 0; d < SD_DIGITS; d++) begin
      if (i_cfg.comp_sd[5*d+:4] != '0) begin
        if (i_cfg.comp_sd[5*d+4]) begin
          comp_terms = comp_terms - CSUM_W'(i_wsum >>> i_cfg.comp_sd[5*d+:4]);
        end else begin
          comp_terms = comp_terms + CSUM_W'(i_wsum >>> i_cfg.comp_sd[5*d+:4]);
        end
      end
    end
  end

  assign loop_sum  = (ACC_W + 1)'(prop_r) + (ACC_W + 1)'(integ_r);
  assign corr_full = CSUM_W'($signed(loop_sum[ACC_W:INT_FRAC])) - comp_terms;

  logic corr_sat;
  logic signed [CORR_W-1:0] corr_next;

  always_comb begin
    corr_sat = 1'b1;
    if (corr_full > CORR_MAX) begin
      corr_next = $signed(CORR_MAX[CORR_W-1:0]);
    end else if (corr_full < CORR_MIN) begin
      corr_next = $signed(CORR_MIN[CORR_W-1:0]);
    end else begin
      corr_next = $signed(corr_full[CORR_W-1:0]);
      corr_sat  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_corr <= '0;
      loop_sat_r <= 1'b0;
    end else begin
      o_corr <= corr_next;
      loop_sat_r <= corr_sat
          || (update && !i_cfg.clear
              && (prop7_r.saturated || integ_step7_r.saturated || integ_sum.saturated));
    end
  end

  // lock detector: energies, squares in one stage and their sum in the next
  logic lvalid2_r;
  logic [LANES-1:0] on2_r;
  logic [LANES-1:0] mid2_r;
  logic [LANES-1:0][SQ_W-1:0] re_square2_r;
  logic [LANES-1:0][SQ_W-1:0] im_square2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lvalid2_r <= 1'b0;
    end else begin
      lvalid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    on2_r  <= on1_r;
    mid2_r <= mid1_r;
    for (int j = 0; j < LANES; j++) begin
      re_square2_r[j] <= $unsigned(SQ_W'(pts1_r[j].re) * SQ_W'(pts1_r[j].re));
      im_square2_r[j] <= $unsigned(SQ_W'(pts1_r[j].im) * SQ_W'(pts1_r[j].im));
    end
  end

  logic lvalid3_r;
  logic [LANES-1:0] on3_r;
  logic [LANES-1:0] mid3_r;
  logic [LANES-1:0][SQ_W-1:0] energy3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lvalid3_r <= 1'b0;
    end else begin
      lvalid3_r <= lvalid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    on3_r  <= on2_r;
    mid3_r <= mid2_r;
    for (int j = 0; j < LANES; j++) begin
      energy3_r[j] <= re_square2_r[j] + im_square2_r[j];
    end
  end

  logic lvalid4_r;
  logic [GROUPS-1:0][ESQ_W-1:0] on_group4_r;
  logic [GROUPS-1:0][ESQ_W-1:0] mid_group4_r;
  logic [GROUPS-1:0][ESQ_W-1:0] on_group;
  logic [GROUPS-1:0][ESQ_W-1:0] mid_group;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      on_group[g]  = '0;
      mid_group[g] = '0;
      for (int k = 0; k < 4; k++) begin
        if (on3_r[4*g+k]) on_group[g] = on_group[g] + ESQ_W'(energy3_r[4*g+k]);
        if (mid3_r[4*g+k]) mid_group[g] = mid_group[g] + ESQ_W'(energy3_r[4*g+k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lvalid4_r <= 1'b0;
    end else begin
      lvalid4_r <= lvalid3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    on_group4_r  <= on_group;
    mid_group4_r <= mid_group;
  end

  // lock detector: window sums
  logic lvalid5_r;
  logic [EVEC_W-1:0] on_energy;
  logic [EVEC_W-1:0] mid_energy;
  logic [EVEC_W-1:0] on_energy5_r;
  logic [EVEC_W-1:0] mid_energy5_r;

  always_comb begin
    on_energy  = '0;
    mid_energy = '0;
    for (int g = 0; g < GROUPS; g++) begin
      on_energy  = on_energy + EVEC_W'(on_group4_r[g]);
      mid_energy = mid_energy + EVEC_W'(mid_group4_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lvalid5_r <= 1'b0;
    end else begin
      lvalid5_r <= lvalid4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    on_energy5_r  <= on_energy;
    mid_energy5_r <= mid_energy;
  end

  localparam logic signed [LOCK_ACC_W-1:0] ZERO_ACC = '0;

  logic [15:0] win_count_r;
  logic win_last;
  logic win_done_r;
  logic signed [LOCK_ACC_W-1:0] diff_acc_r;
  logic [LOCK_ACC_W-1:0] sum_acc_r;

  assign win_last = win_count_r >= 16'((32'd1 << i_cfg.lock_win) - 32'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_count_r <= '0;
      win_done_r  <= 1'b0;
      diff_acc_r  <= '0;
      sum_acc_r   <= '0;
    end else begin
      win_done_r <= lvalid5_r && win_last;
      if (lvalid5_r) begin
        win_count_r <= win_last ? '0 : win_count_r + 16'd1;
        diff_acc_r <= (win_done_r ? ZERO_ACC : diff_acc_r) + $signed(
            LOCK_ACC_W'(on_energy5_r)
        ) - $signed(
            LOCK_ACC_W'(mid_energy5_r)
        );
        sum_acc_r <= (win_done_r ? '0 : sum_acc_r) + LOCK_ACC_W'(on_energy5_r)
            + LOCK_ACC_W'(mid_energy5_r);
      end else if (win_done_r) begin
        diff_acc_r <= '0;
        sum_acc_r  <= '0;
      end
    end
  end

  // lock detector: normalisation and decision
  logic norm_valid_r;
  logic [SHIFT_W-1:0] norm_shift;
  logic [SHIFT_W-1:0] norm_shift_r;
  logic signed [LOCK_ACC_W-1:0] diff_snap_r;
  logic [LOCK_ACC_W-1:0] sum_snap_r;

  always_comb begin
    norm_shift = '0;
    for (int b = NORM_W; b < LOCK_ACC_W; b++) begin
      if (sum_acc_r[b]) norm_shift = SHIFT_W'(unsigned'(b - NORM_W + 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else begin
      norm_valid_r <= win_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    norm_shift_r <= norm_shift;
    diff_snap_r  <= diff_acc_r;
    sum_snap_r   <= sum_acc_r;
  end

  logic cmp_valid_r;
  logic signed [RATIO_W-1:0] metric_r;
  logic [NORM_W-1:0] sum_norm_r;
  logic [LOCK_ACC_W-1:0] sum_shifted;
  logic signed [LOCK_ACC_W-1:0] diff_shifted;

  assign sum_shifted  = sum_snap_r >> norm_shift_r;
  assign diff_shifted = diff_snap_r >>> norm_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
      metric_r <= '0;
    end else begin
      cmp_valid_r <= norm_valid_r;
      if (norm_valid_r) metric_r <= $signed(diff_shifted[RATIO_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_norm_r <= sum_shifted[NORM_W-1:0];
  end

  logic dec_valid_r;
  logic signed [RATIO_W+NORM_W+1:0] metric_up_r;
  localparam int LEVEL_W = RATIO_W + NORM_W;
  logic [RATIO_W+NORM_W-1:0] on_level_r;
  logic [RATIO_W+NORM_W-1:0] off_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= cmp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    metric_up_r <= (RATIO_W + NORM_W + 2)'(metric_r) <<< 16;
    on_level_r  <= LEVEL_W'(i_cfg.lock_on) * LEVEL_W'(sum_norm_r);
    off_level_r <= LEVEL_W'(i_cfg.lock_off) * LEVEL_W'(sum_norm_r);
  end

  logic lock_r;
  logic lock_gain_r;
  logic lock_loss_r;
  logic lock_rise;
  logic lock_fall;

  assign lock_rise = dec_valid_r && !lock_r && (metric_up_r >= $signed({2'b00, on_level_r}));
  assign lock_fall = dec_valid_r && lock_r && (metric_up_r < $signed({2'b00, off_level_r}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
      lock_gain_r <= 1'b0;
      lock_loss_r <= 1'b0;
    end else begin
      lock_gain_r <= lock_rise;
      lock_loss_r <= lock_fall;
      if (lock_rise) lock_r <= 1'b1;
      if (lock_fall) lock_r <= 1'b0;
    end
  end

  // status and events
  always_comb begin
    o_stat.lock = lock_r;
    o_stat.integ = $signed(integ_r[ACC_W-1:INT_FRAC]);
    o_stat.lock_metric = metric_r;
    o_evt.int_sat = loop_sat_r;
    o_evt.lock_gain = lock_gain_r;
    o_evt.lock_loss = lock_loss_r;
  end

`ifndef SYNTHESIS
  initial begin
    assert (WCOUNT_MAX <= 16)
    else $fatal(1, "rdm_ted reciprocal table covers up to sixteen errors per window");
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_count <= COUNT_W'(unsigned'(LANES)));

  a_num_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid3_r |-> num3_r <= NUM_W'(unsigned'(SYMS)));

  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_enter |-> (window_count >= WCOUNT_W'(window_fill))
      && (window_count <= WCOUNT_LIMIT));

  a_err_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid5_r |-> (err5_r <= ERR_MAX) && (err5_r >= -ERR_MAX));

  a_lock_norm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      norm_valid_r |-> (sum_shifted < (LOCK_ACC_W'(unsigned'(1)) << NORM_W))
      && (diff_shifted <= $signed(
      sum_shifted
  )) && (diff_shifted >= -$signed(
      sum_shifted
  ) - 1));

  a_hist_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hist_sum_r <= PSUM_W'(SMOOTH - 1) * PSUM_W'(ERR_MAX))
      && (hist_sum_r >= -PSUM_W'(SMOOTH - 1) * PSUM_W'(ERR_MAX)));

  a_sd_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cfg.comp_sd[15]);
`endif

endmodule
