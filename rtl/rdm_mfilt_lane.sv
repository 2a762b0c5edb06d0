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

  // stages 3 and 4: tap sums
  // The sums need only two stages at this clock. The result waits three more stages, because
  // the lane latency is part of the timing loop's delay budget.
  localparam int GROUP = 7;
  localparam int GROUPS = (MFILT_COEFS + GROUP - 1) / GROUP;
  localparam int PART_W = PROD_W + $clog2(GROUP);
  localparam int DELAY = 3;

  logic signed [PART_W-1:0] part_re_3_r[GROUPS];
  logic signed [PART_W-1:0] part_im_3_r[GROUPS];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic signed [PART_W-1:0] part_re;
      logic signed [PART_W-1:0] part_im;
      part_re = '0;
      part_im = '0;
      for (int k = g * GROUP; k < (g + 1) * GROUP && k < MFILT_COEFS; k++) begin
        part_re += PART_W'(prod_re_2_r[k]);
        part_im += PART_W'(prod_im_2_r[k]);
      end
      part_re_3_r[g] <= part_re;
      part_im_3_r[g] <= part_im;
    end
  end

  logic signed [SUM_W-1:0] sum_re_r[DELAY+1];
  logic signed [SUM_W-1:0] sum_im_r[DELAY+1];

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] total_re;
    logic signed [SUM_W-1:0] total_im;
    total_re = '0;
    total_im = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total_re += SUM_W'(part_re_3_r[g]);
      total_im += SUM_W'(part_im_3_r[g]);
    end
    sum_re_r[0] <= total_re;
    sum_im_r[0] <= total_im;
    for (int d = 1; d <= DELAY; d++) begin
      sum_re_r[d] <= sum_re_r[d-1];
      sum_im_r[d] <= sum_im_r[d-1];
    end
  end

  // valid, stages 3 to 7
  logic [DELAY+1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DELAY:0], i_prod_valid};
    end
  end

  assign o_valid  = valid_r[DELAY+1];
  assign o_sum_re = sum_re_r[DELAY];
  assign o_sum_im = sum_im_r[DELAY];

`ifndef SYNTHESIS
  property p_valid_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        o_valid
    );
  endproperty
  a_valid_known :
  assert property (p_valid_known);
`endif

endmodule
