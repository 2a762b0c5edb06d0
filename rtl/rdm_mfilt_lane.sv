module rdm_mfilt_lane
  import rdm_pkg::*;
#(
    localparam int PAIR_W = SMP_W + 1,
    localparam int PROD_W = MFILT_COEF_MAX_W + PAIR_W,
    localparam int SUM_W  = PROD_W + $clog2(MFILT_COEFS)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic        [MFILT_COEFS-1:0][COEF_W-1:0] i_coef,
    input  cplx_t       [ MFILT_TAPS-1:0]             i_taps,
    input  logic                                      i_prod_valid,
    output logic                                      o_valid,
    output logic signed [      SUM_W-1:0]             o_sum_re,
    output logic signed [      SUM_W-1:0]             o_sum_im
);

  localparam int HIST = MFILT_TAPS - 1;
  localparam int CENTRE = MFILT_COEFS - 1;

  // stage 1: folded pairs
  logic signed [PAIR_W-1:0] pair_re_1_r[MFILT_COEFS];
  logic signed [PAIR_W-1:0] pair_im_1_r[MFILT_COEFS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < CENTRE; k++) begin
      pair_re_1_r[k] <= PAIR_W'(i_taps[HIST-k].re) + PAIR_W'(i_taps[k].re);
      pair_im_1_r[k] <= PAIR_W'(i_taps[HIST-k].im) + PAIR_W'(i_taps[k].im);
    end
    pair_re_1_r[CENTRE] <= PAIR_W'(i_taps[CENTRE].re);
    pair_im_1_r[CENTRE] <= PAIR_W'(i_taps[CENTRE].im);
  end

  // stage 2: coefficient products, each at its own tap's width
  logic signed [PROD_W-1:0] prod_re_2_r[MFILT_COEFS];
  logic signed [PROD_W-1:0] prod_im_2_r[MFILT_COEFS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < MFILT_COEFS; k++) begin
      logic signed [MFILT_COEF_MAX_W-1:0] coef;
      coef = MFILT_COEF_MAX_W'(mfilt_coef_value(i_coef[k], MFILT_COEF_W[k]));
      prod_re_2_r[k] <= PROD_W'(coef) * PROD_W'(pair_re_1_r[k]);
      prod_im_2_r[k] <= PROD_W'(coef) * PROD_W'(pair_im_1_r[k]);
    end
  end

  // stages 3 to 7: tap sums
  logic valid_re;
  logic valid_im;

  rdm_front_sum #(
      .COUNT(MFILT_COEFS),
      .IN_W (PROD_W)
  ) u_sum_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_prod_valid),
      .i_terms(prod_re_2_r),
      .o_valid(valid_re),
      .o_sum  (o_sum_re)
  );

  rdm_front_sum #(
      .COUNT(MFILT_COEFS),
      .IN_W (PROD_W)
  ) u_sum_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_prod_valid),
      .i_terms(prod_im_2_r),
      .o_valid(valid_im),
      .o_sum  (o_sum_im)
  );

  assign o_valid = valid_re;

`ifndef SYNTHESIS
  property p_sums_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) valid_re == valid_im;
  endproperty
  a_sums_aligned :
  assert property (p_sums_aligned);
`endif

endmodule
