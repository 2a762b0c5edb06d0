module rdm_eq_filter
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  window_t                             i_window,
    input  taps_t                               i_taps,
    output logic                                o_valid,
    output sym_t    [            WORD_SYMS-1:0] o_syms,
    output logic    [$clog2(2*WORD_SYMS+1)-1:0] o_sat
);

  localparam int STAGES = 6;
  localparam int SAT_CNT_W = $clog2(2 * WORD_SYMS + 1);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // valid chain
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // products, four per tap and symbol
  prod_t [WORD_SYMS-1:0][EQ_TAPS-1:0] rr_r;
  prod_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ii_r;
  prod_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ri_r;
  prod_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ir_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        rr_r[s][k] <= PROD_W'(i_window[15+2*s-k].re) * PROD_W'(i_taps[k].re);
        ii_r[s][k] <= PROD_W'(i_window[15+2*s-k].im) * PROD_W'(i_taps[k].im);
        ri_r[s][k] <= PROD_W'(i_window[15+2*s-k].re) * PROD_W'(i_taps[k].im);
        ir_r[s][k] <= PROD_W'(i_window[15+2*s-k].im) * PROD_W'(i_taps[k].re);
      end
    end
  end

  // complex products
  sum_t [WORD_SYMS-1:0][EQ_TAPS-1:0] cre_r;
  sum_t [WORD_SYMS-1:0][EQ_TAPS-1:0] cim_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        cre_r[s][k] <= SUM_W'(rr_r[s][k]) - SUM_W'(ii_r[s][k]);
        cim_r[s][k] <= SUM_W'(ri_r[s][k]) + SUM_W'(ir_r[s][k]);
      end
    end
  end

  // adder tree over the taps
  sum_t [WORD_SYMS-1:0][7:0] l1_re_r;
  sum_t [WORD_SYMS-1:0][7:0] l1_im_r;
  sum_t [WORD_SYMS-1:0][3:0] l2_re_r;
  sum_t [WORD_SYMS-1:0][3:0] l2_im_r;
  sum_t [WORD_SYMS-1:0][1:0] l3_re_r;
  sum_t [WORD_SYMS-1:0][1:0] l3_im_r;
  sum_t [WORD_SYMS-1:0]      sum_re_r;
  sum_t [WORD_SYMS-1:0]      sum_im_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int i = 0; i < 8; i++) begin
        l1_re_r[s][i] <= cre_r[s][2*i] + cre_r[s][2*i+1];
        l1_im_r[s][i] <= cim_r[s][2*i] + cim_r[s][2*i+1];
      end
      for (int i = 0; i < 4; i++) begin
        l2_re_r[s][i] <= l1_re_r[s][2*i] + l1_re_r[s][2*i+1];
        l2_im_r[s][i] <= l1_im_r[s][2*i] + l1_im_r[s][2*i+1];
      end
      for (int i = 0; i < 2; i++) begin
        l3_re_r[s][i] <= l2_re_r[s][2*i] + l2_re_r[s][2*i+1];
        l3_im_r[s][i] <= l2_im_r[s][2*i] + l2_im_r[s][2*i+1];
      end
      sum_re_r[s] <= l3_re_r[s][0] + l3_re_r[s][1];
      sum_im_r[s] <= l3_im_r[s][0] + l3_im_r[s][1];
    end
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

  logic [WORD_SYMS-1:0] sat_re;
  logic [WORD_SYMS-1:0] sat_im;
  sym_t [WORD_SYMS-1:0] syms_nxt;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      {sat_re[s], syms_nxt[s].re} = round_sat(sum_re_r[s]);
      {sat_im[s], syms_nxt[s].im} = round_sat(sum_im_r[s]);
    end
  end

  logic [SAT_CNT_W-1:0] sat_nxt;

  always_comb begin
    sat_nxt = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      sat_nxt = sat_nxt + SAT_CNT_W'(sat_re[s]) + SAT_CNT_W'(sat_im[s]);
    end
  end

  logic                 valid_out_r;
  logic [SAT_CNT_W-1:0] sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_out_r <= 1'b0;
      sat_r       <= '0;
    end else begin
      valid_out_r <= valid_r[STAGES-1];
      sat_r       <= valid_r[STAGES-1] ? sat_nxt : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_syms <= syms_nxt;
  end

  assign o_valid = valid_out_r;
  assign o_sat   = sat_r;

`ifndef SYNTHESIS
  a_sat_only_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_sat == '0);
  a_sat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_sat) <= 2 * WORD_SYMS);
`endif

endmodule
