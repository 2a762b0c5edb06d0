module rdm_eq_filter_sym
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  sym_t  [EQ_TAPS-1:0] i_points,
    input  taps_t               i_taps,
    output sym_t                o_sym,
    output logic                o_sat_re,
    output logic                o_sat_im
);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // products, four per tap
  prod_t [EQ_TAPS-1:0] rr_r;
  prod_t [EQ_TAPS-1:0] ii_r;
  prod_t [EQ_TAPS-1:0] ri_r;
  prod_t [EQ_TAPS-1:0] ir_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < EQ_TAPS; k++) begin
      rr_r[k] <= PROD_W'(i_points[k].re) * PROD_W'(i_taps[k].re);
      ii_r[k] <= PROD_W'(i_points[k].im) * PROD_W'(i_taps[k].im);
      ri_r[k] <= PROD_W'(i_points[k].re) * PROD_W'(i_taps[k].im);
      ir_r[k] <= PROD_W'(i_points[k].im) * PROD_W'(i_taps[k].re);
    end
  end

  // complex products
  sum_t [EQ_TAPS-1:0] cre_r;
  sum_t [EQ_TAPS-1:0] cim_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < EQ_TAPS; k++) begin
      cre_r[k] <= SUM_W'(rr_r[k]) - SUM_W'(ii_r[k]);
      cim_r[k] <= SUM_W'(ri_r[k]) + SUM_W'(ir_r[k]);
    end
  end

  // adder tree over the taps
  sum_t [7:0] l1_re_r;
  sum_t [7:0] l1_im_r;
  sum_t [3:0] l2_re_r;
  sum_t [3:0] l2_im_r;
  sum_t [1:0] l3_re_r;
  sum_t [1:0] l3_im_r;
  sum_t       sum_re_r;
  sum_t       sum_im_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 8; i++) begin
      l1_re_r[i] <= cre_r[2*i] + cre_r[2*i+1];
      l1_im_r[i] <= cim_r[2*i] + cim_r[2*i+1];
    end
    for (int i = 0; i < 4; i++) begin
      l2_re_r[i] <= l1_re_r[2*i] + l1_re_r[2*i+1];
      l2_im_r[i] <= l1_im_r[2*i] + l1_im_r[2*i+1];
    end
    for (int i = 0; i < 2; i++) begin
      l3_re_r[i] <= l2_re_r[2*i] + l2_re_r[2*i+1];
      l3_im_r[i] <= l2_im_r[2*i] + l2_im_r[2*i+1];
    end
    sum_re_r <= l3_re_r[0] + l3_re_r[1];
    sum_im_r <= l3_im_r[0] + l3_im_r[1];
  end

  // round and saturate
  function automatic logic [SYM_W:0] round_sat(input sum_t sum);
    sum_t rounded;
    rounded = (sum + SUM_W'(1 << 13)) >>> 14;
    if (rounded > SUM_W'(32767)) begin
      return {1'b1, 16'h7fff};
    end
    if (rounded < -SUM_W'(32768)) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, rounded[SYM_W-1:0]};
  endfunction

  logic sat_re;
  logic sat_im;
  sym_t sym_nxt;

  assign {sat_re, sym_nxt.re} = round_sat(sum_re_r);
  assign {sat_im, sym_nxt.im} = round_sat(sum_im_r);

  always_ff @(posedge i_clk) begin
    o_sym    <= sym_nxt;
    o_sat_re <= sat_re;
    o_sat_im <= sat_im;
  end

`ifndef SYNTHESIS
  a_sat_re_clamps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat_re |-> o_sym.re == 16'sh7fff || o_sym.re == 16'sh8000);
  a_sat_im_clamps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat_im |-> o_sym.im == 16'sh7fff || o_sym.im == 16'sh8000);
`endif

endmodule
