module rdm_carrier_track_offset
  import rdm_pkg::*;
  import rdm_carrier_track_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_adapt,
    input  logic                        i_valid,
    input  sym_t        [WORD_SYMS-1:0] i_syms,
    input  sym_t        [WORD_SYMS-1:0] i_decs,
    input  logic        [WORD_SYMS-1:0] i_usable,
    output logic signed [ OFFSET_W-1:0] o_re,
    output logic signed [ OFFSET_W-1:0] o_im
);

  localparam int ERR_W = SYM_W + 1;
  localparam int SUM_W = ERR_W + 3;
  localparam int PROD_W = SUM_W + INV_W;
  localparam int ACC_W = OFFSET_W + OFFSET_FRAC;
  localparam int COUNT_W = $clog2(WORD_SYMS + 1);
  localparam int MEAN_SHIFT = 16 - OFFSET_FRAC;
  localparam logic signed [ACC_W:0] ACC_HALF = (ACC_W + 1)'(1 << (OFFSET_FRAC - 1));

  logic [4:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:1], i_valid};
    end
  end

  // stage 1: y - d of each usable symbol and their count
  logic signed [  ERR_W-1:0] err_re_r1[WORD_SYMS];
  logic signed [  ERR_W-1:0] err_im_r1[WORD_SYMS];
  logic        [COUNT_W-1:0] count;
  logic        [COUNT_W-1:0] count_r1;

  always_comb begin
    count = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      count = count + COUNT_W'(i_usable[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      err_re_r1[s] <= '0;
      err_im_r1[s] <= '0;
      if (i_usable[s]) begin
        err_re_r1[s] <= ERR_W'(i_syms[s].re) - ERR_W'(i_decs[s].re);
        err_im_r1[s] <= ERR_W'(i_syms[s].im) - ERR_W'(i_decs[s].im);
      end
    end
    count_r1 <= count;
  end

  // stages 2 and 3: word sum
  logic signed [  SUM_W-1:0] pair_re_r2[WORD_SYMS/2];
  logic signed [  SUM_W-1:0] pair_im_r2[WORD_SYMS/2];
  logic        [COUNT_W-1:0] count_r2;
  logic signed [  SUM_W-1:0] sum_re_r3;
  logic signed [  SUM_W-1:0] sum_im_r3;
  logic        [COUNT_W-1:0] count_r3;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < WORD_SYMS / 2; p++) begin
      pair_re_r2[p] <= SUM_W'(err_re_r1[2*p]) + SUM_W'(err_re_r1[2*p+1]);
      pair_im_r2[p] <= SUM_W'(err_im_r1[2*p]) + SUM_W'(err_im_r1[2*p+1]);
    end
    count_r2  <= count_r1;
    sum_re_r3 <= (pair_re_r2[0] + pair_re_r2[1]) + (pair_re_r2[2] + pair_re_r2[3]);
    sum_im_r3 <= (pair_im_r2[0] + pair_im_r2[1]) + (pair_im_r2[2] + pair_im_r2[3]);
    count_r3  <= count_r2;
  end

  // stage 4: mean over the usable symbols, with OFFSET_FRAC fraction bits
  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;
  logic signed [ ACC_W-1:0] mean_re_r4;
  logic signed [ ACC_W-1:0] mean_im_r4;
  logic                     has_mean_r4;

  assign prod_re = PROD_W'(sum_re_r3) * PROD_W'($signed({1'b0, INV_COUNT[count_r3]}));
  assign prod_im = PROD_W'(sum_im_r3) * PROD_W'($signed({1'b0, INV_COUNT[count_r3]}));

  always_ff @(posedge i_clk) begin
    mean_re_r4  <= ACC_W'(prod_re >>> MEAN_SHIFT);
    mean_im_r4  <= ACC_W'(prod_im >>> MEAN_SHIFT);
    has_mean_r4 <= count_r3 != '0;
  end

  // running mean, 2^-OFFSET_SHIFT of the difference per word
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic signed [  ACC_W:0] next_re;
  logic signed [  ACC_W:0] next_im;
  logic                    update;

  assign next_re = (ACC_W + 1)'(acc_re_r)
      + (((ACC_W + 1)'(mean_re_r4) - (ACC_W + 1)'(acc_re_r)) >>> OFFSET_SHIFT);
  assign next_im = (ACC_W + 1)'(acc_im_r)
      + (((ACC_W + 1)'(mean_im_r4) - (ACC_W + 1)'(acc_im_r)) >>> OFFSET_SHIFT);
  assign update = valid_r[4] & has_mean_r4 & i_adapt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
    end else if (!i_enable) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
    end else if (update) begin
      acc_re_r <= ACC_W'(next_re);
      acc_im_r <= ACC_W'(next_im);
    end
  end

  // offset rounded half up to whole symbol units
  assign o_re = OFFSET_W'(((ACC_W + 1)'(acc_re_r) + ACC_HALF) >>> OFFSET_FRAC);
  assign o_im = OFFSET_W'(((ACC_W + 1)'(acc_im_r) + ACC_HALF) >>> OFFSET_FRAC);

`ifndef SYNTHESIS
  // a running mean of word means stays within their range, so the accumulator never wraps
  a_acc_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update |-> next_re[ACC_W] == next_re[ACC_W-1] && next_im[ACC_W] == next_im[ACC_W-1]);

  a_mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> (prod_re >>> MEAN_SHIFT) == PROD_W'(ACC_W'(prod_re >>> MEAN_SHIFT))
      && (prod_im >>> MEAN_SHIFT) == PROD_W'(ACC_W'(prod_im >>> MEAN_SHIFT)));

  a_disabled_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_enable
  ) |-> o_re == '0 && o_im == '0);
`endif

endmodule
