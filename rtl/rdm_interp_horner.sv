module rdm_interp_horner
  import rdm_pkg::*;
  import rdm_interp_coef_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed [BRANCH_W-1:0] i_branch[1:FARROW_BRANCHES-1],
    input  logic signed [   SMP_W-1:0] i_center,
    input  logic        [    MU_W-1:0] i_mu,
    output logic signed [   SYM_W-1:0] o_pt
);

  localparam int PROD_W = HORNER_W + MU_W;
  localparam int SUM_W = BRANCH_W + 1;
  localparam int SHIFT3 = HORNER3_FRAC + MU_W - BRANCH_FRAC;
  localparam int SHIFT2 = HORNER2_FRAC + MU_W - BRANCH_FRAC;
  localparam int SHIFT1 = HORNER1_FRAC + MU_W - BRANCH_FRAC;
  localparam int OUT_SHIFT = BRANCH_FRAC - OUT_FRAC;
  localparam logic [BRANCH_FRAC-1:0] OUT_ROUND = BRANCH_FRAC'(1) << (OUT_SHIFT - 1);

  // product of a horner operand and the unsigned mu
  function automatic logic signed [PROD_W-1:0] mu_product(input logic signed [HORNER_W-1:0] operand,
                                                          input logic [MU_W-1:0] mu);
    // mu is below one, so the top bit of the extended product is a sign copy
    logic signed [MU_W:0] operand_ext;
    logic signed [MU_W:0] mu_ext;
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [2*MU_W+1:0] full;
    /* verilator lint_on UNUSEDSIGNAL */
    operand_ext = (MU_W + 1)'(operand);
    mu_ext = $signed({1'b0, mu});
    full = (2 * MU_W + 2)'(operand_ext) * (2 * MU_W + 2)'(mu_ext);
    return $signed(full[PROD_W-1:0]);
  endfunction

  // stage 3: branch selection registered, q3
  logic signed [HORNER_W-1:0] q3_r;
  logic signed [BRANCH_W-1:0] b2_s3_r;
  logic signed [BRANCH_W-1:0] b1_s3_r;
  logic signed [   SMP_W-1:0] center_s3_r;
  logic        [    MU_W-1:0] mu_s3_r;
  logic signed [BRANCH_W-1:0] b3_shifted;

  assign b3_shifted = i_branch[3] >>> (BRANCH_FRAC - HORNER3_FRAC);

  always_ff @(posedge i_clk) begin
    q3_r        <= $signed(b3_shifted[HORNER_W-1:0]);
    b2_s3_r     <= i_branch[2];
    b1_s3_r     <= i_branch[1];
    center_s3_r <= i_center;
    mu_s3_r     <= i_mu;
  end

  // stage 4: q3 * mu
  logic signed [  PROD_W-1:0] prod3_r;
  logic signed [BRANCH_W-1:0] b2_s4_r;
  logic signed [BRANCH_W-1:0] b1_s4_r;
  logic signed [   SMP_W-1:0] center_s4_r;
  logic        [    MU_W-1:0] mu_s4_r;

  always_ff @(posedge i_clk) begin
    prod3_r     <= mu_product(q3_r, mu_s3_r);
    b2_s4_r     <= b2_s3_r;
    b1_s4_r     <= b1_s3_r;
    center_s4_r <= center_s3_r;
    mu_s4_r     <= mu_s3_r;
  end

  // stage 5: add branch 2, q2
  logic signed [   SUM_W-1:0] sum2;
  logic signed [   SUM_W-1:0] sum2_shifted;
  logic signed [HORNER_W-1:0] q2_r;
  logic signed [BRANCH_W-1:0] b1_s5_r;
  logic signed [   SMP_W-1:0] center_s5_r;
  logic        [    MU_W-1:0] mu_s5_r;

  assign sum2 = SUM_W'(prod3_r >>> SHIFT3) + SUM_W'(b2_s4_r);
  assign sum2_shifted = sum2 >>> (BRANCH_FRAC - HORNER2_FRAC);

  always_ff @(posedge i_clk) begin
    q2_r        <= $signed(sum2_shifted[HORNER_W-1:0]);
    b1_s5_r     <= b1_s4_r;
    center_s5_r <= center_s4_r;
    mu_s5_r     <= mu_s4_r;
  end

  // stage 6: q2 * mu
  logic signed [  PROD_W-1:0] prod2_r;
  logic signed [BRANCH_W-1:0] b1_s6_r;
  logic signed [   SMP_W-1:0] center_s6_r;
  logic        [    MU_W-1:0] mu_s6_r;

  always_ff @(posedge i_clk) begin
    prod2_r     <= mu_product(q2_r, mu_s5_r);
    b1_s6_r     <= b1_s5_r;
    center_s6_r <= center_s5_r;
    mu_s6_r     <= mu_s5_r;
  end

  // stage 7: add branch 1, q1
  logic signed [   SUM_W-1:0] sum1;
  logic signed [   SUM_W-1:0] sum1_shifted;
  logic signed [HORNER_W-1:0] q1_r;
  logic signed [   SMP_W-1:0] center_s7_r;
  logic        [    MU_W-1:0] mu_s7_r;

  assign sum1 = SUM_W'(prod2_r >>> SHIFT2) + SUM_W'(b1_s6_r);
  assign sum1_shifted = sum1 >>> (BRANCH_FRAC - HORNER1_FRAC);

  always_ff @(posedge i_clk) begin
    q1_r        <= $signed(sum1_shifted[HORNER_W-1:0]);
    center_s7_r <= center_s6_r;
    mu_s7_r     <= mu_s6_r;
  end

  // stage 8: q1 * mu
  logic signed [PROD_W-1:0] prod1_r;
  logic signed [ SMP_W-1:0] center_s8_r;

  always_ff @(posedge i_clk) begin
    prod1_r     <= mu_product(q1_r, mu_s7_r);
    center_s8_r <= center_s7_r;
  end

  // stage 9: add the base sample, whose branch value is the sample with the rounding constant below it
  logic signed [   SUM_W-1:0] sum0;
  logic signed [   SUM_W-1:0] sum0_shifted;
  logic signed [BRANCH_W-1:0] b0;

  assign b0 = BRANCH_W'($signed({center_s8_r, OUT_ROUND}));
  assign sum0 = SUM_W'(prod1_r >>> SHIFT1) + SUM_W'(b0);
  assign sum0_shifted = sum0 >>> OUT_SHIFT;

  always_ff @(posedge i_clk) begin
    o_pt <= $signed(sum0_shifted[SYM_W-1:0]);
  end

`ifndef SYNTHESIS
  // narrowings never overflow
  function automatic bit fits(input logic signed [SUM_W-1:0] value, input int width);
    logic signed [SUM_W-1:0] top;
    top = value >>> (width - 1);
    return &top || ~|top;
  endfunction

  // stage valids, only to qualify the checks
  logic [8:3] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[7:3], i_valid};
    end
  end

  a_q3_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> fits(
      SUM_W'(b3_shifted), HORNER_W
  ));
  a_q2_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[4] |-> fits(
      sum2_shifted, HORNER_W
  ));
  a_q1_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[6] |-> fits(
      sum1_shifted, HORNER_W
  ));
  a_out_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[8] |-> fits(
      sum0_shifted, SYM_W
  ));
`endif

endmodule
