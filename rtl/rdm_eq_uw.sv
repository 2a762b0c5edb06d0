module rdm_eq_uw
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  sym_t       [WORD_SYMS-1:0] i_syms,
    input  sym_tag_t   [WORD_SYMS-1:0] i_tags,
    input  frame_cfg_t [          1:0] i_frame_cfg,
    input  logic                       i_enable,
    input  logic                       i_dd,
    input  logic                       i_clear,
    output logic                       o_fail
);

  localparam int SYM_IDX_W = $clog2(WORD_SYMS);
  localparam int BIT_IDX_W = $clog2(UW_MAX);
  localparam int UV_W = SYM_W + 1;
  localparam int L1_W = UW_TERM_W + 1;
  localparam int L2_W = UW_TERM_W + 2;
  localparam int L3_W = UW_TERM_W + 3;
  localparam int POW_W = 2 * UW_MAG_W;
  localparam logic [UW_K_W-1:0] K_MAX = '1;

  typedef logic signed [UV_W-1:0] uv_t;
  typedef logic signed [L1_W-1:0] l1_t;
  typedef logic signed [L2_W-1:0] l2_t;
  typedef logic signed [L3_W-1:0] l3_t;
  typedef logic signed [UW_ACC_W-1:0] uw_acc_t;
  typedef logic signed [UW_MAG_W-1:0] mag_t;

  typedef struct packed {
    logic signed [UW_TERM_W-1:0] re;
    logic signed [UW_TERM_W-1:0] im;
  } term_t;

  // frame index of each symbol
  logic [   UW_K_W-1:0] k_last_r;
  logic                 sof_any;
  logic [SYM_IDX_W-1:0] sof_pos;
  logic [   UW_K_W-1:0] k_sym    [WORD_SYMS];

  always_comb begin
    sof_any = 1'b0;
    sof_pos = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (i_tags[s].sof) begin
        sof_any = 1'b1;
        sof_pos = SYM_IDX_W'(unsigned'(s));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      logic [UW_K_W:0] count;
      count = {1'b0, k_last_r} + (UW_K_W + 1)'(unsigned'(s + 1));
      if (sof_any && SYM_IDX_W'(unsigned'(s)) >= sof_pos) begin
        k_sym[s] = UW_K_W'(SYM_IDX_W'(unsigned'(s)) - sof_pos);
      end else if (count > {1'b0, K_MAX}) begin
        k_sym[s] = K_MAX;
      end else begin
        k_sym[s] = count[UW_K_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_last_r <= K_MAX;
    end else if (i_valid) begin
      k_last_r <= k_sym[WORD_SYMS-1];
    end
  end

  // stage 1: index, field and bank of each symbol
  logic                             valid1_r;
  logic                             sof1_r;
  sym_t [WORD_SYMS-1:0]             y1_r;
  logic [WORD_SYMS-1:0][UW_K_W-1:0] k1_r;
  logic [WORD_SYMS-1:0]             uw1_r;
  logic [WORD_SYMS-1:0]             bank1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
    sof1_r <= sof_any;
    y1_r   <= i_syms;
    for (int s = 0; s < WORD_SYMS; s++) begin
      k1_r[s]    <= k_sym[s];
      uw1_r[s]   <= i_tags[s].field == FLD_UW;
      bank1_r[s] <= i_tags[s].bank;
    end
  end

  // stage 2: known symbols and y (1 - j)
  logic                               valid2_r;
  logic                               sof2_r;
  logic                               end2_r;
  uv_t  [WORD_SYMS-1:0]               u2_r;
  uv_t  [WORD_SYMS-1:0]               v2_r;
  logic [WORD_SYMS-1:0][         2:0] use2_r;
  logic [WORD_SYMS-1:0][         2:0] bit2_r;
  logic [WORD_SYMS-1:0]               odd2_r;
  logic                               end_any;

  logic [WORD_SYMS-1:0][UW_LEN_W-1:0] uw_len;
  logic [WORD_SYMS-1:0][  UW_MAX-1:0] pattern;
  logic [WORD_SYMS-1:0]               in_word;

  always_comb begin
    end_any = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      uw_len[s]  = i_frame_cfg[bank1_r[s]].uw_len;
      pattern[s] = i_frame_cfg[bank1_r[s]].uw;
      in_word[s] = valid1_r && uw1_r[s] && k1_r[s] < uw_len[s];
      if (valid1_r && uw1_r[s] && k1_r[s] == uw_len[s] - 1'b1) begin
        end_any = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
    sof2_r <= valid1_r && sof1_r;
    end2_r <= end_any;
    for (int s = 0; s < WORD_SYMS; s++) begin
      u2_r[s]      <= UV_W'(y1_r[s].re) + UV_W'(y1_r[s].im);
      v2_r[s]      <= UV_W'(y1_r[s].im) - UV_W'(y1_r[s].re);
      use2_r[s][0] <= in_word[s];
      use2_r[s][1] <= in_word[s] && k1_r[s] != '0;
      use2_r[s][2] <= in_word[s] && k1_r[s] + 1'b1 < uw_len[s];
      bit2_r[s][0] <= pattern[s][BIT_IDX_W'(k1_r[s])];
      bit2_r[s][1] <= pattern[s][BIT_IDX_W'(k1_r[s]-1'b1)];
      bit2_r[s][2] <= pattern[s][BIT_IDX_W'(k1_r[s]+1'b1)];
      odd2_r[s]    <= k1_r[s][0];
    end
  end

  // stage 3: terms against the symbol at k, k - 1 and k + 1
  function automatic term_t term(input logic signed [UV_W-1:0] u, input logic signed [UV_W-1:0] v,
                                 input logic odd, input logic flip, input logic use_it);
    term_t t;
    if (odd) begin
      t.re = UW_TERM_W'(v);
      t.im = -UW_TERM_W'(u);
    end else begin
      t.re = UW_TERM_W'(u);
      t.im = UW_TERM_W'(v);
    end
    if (flip) begin
      t.re = -t.re;
      t.im = -t.im;
    end
    if (!use_it) begin
      t = '0;
    end
    return t;
  endfunction

  logic                       valid3_r;
  logic                       sof3_r;
  logic                       end3_r;
  term_t [2:0][WORD_SYMS-1:0] term3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
    sof3_r <= sof2_r;
    end3_r <= end2_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      term3_r[0][s] <= term(u2_r[s], v2_r[s], odd2_r[s], bit2_r[s][0], use2_r[s][0]);
      term3_r[1][s] <= term(u2_r[s], v2_r[s], !odd2_r[s], bit2_r[s][1], use2_r[s][1]);
      term3_r[2][s] <= term(u2_r[s], v2_r[s], !odd2_r[s], bit2_r[s][2], use2_r[s][2]);
    end
  end

  // stages 4 to 6: sums over the word
  l1_t  [2:0][3:0] l1_re_r;
  l1_t  [2:0][3:0] l1_im_r;
  l2_t  [2:0][1:0] l2_re_r;
  l2_t  [2:0][1:0] l2_im_r;
  l3_t  [2:0]      l3_re_r;
  l3_t  [2:0]      l3_im_r;
  logic [2:0]      valid_sum_r;
  logic [2:0]      sof_sum_r;
  logic [2:0]      end_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_sum_r <= '0;
    end else begin
      valid_sum_r <= {valid_sum_r[1:0], valid3_r};
    end
    sof_sum_r <= {sof_sum_r[1:0], sof3_r};
    end_sum_r <= {end_sum_r[1:0], end3_r};
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 4; i++) begin
        l1_re_r[c][i] <= L1_W'(term3_r[c][2*i].re) + L1_W'(term3_r[c][2*i+1].re);
        l1_im_r[c][i] <= L1_W'(term3_r[c][2*i].im) + L1_W'(term3_r[c][2*i+1].im);
      end
      for (int i = 0; i < 2; i++) begin
        l2_re_r[c][i] <= L2_W'(l1_re_r[c][2*i]) + L2_W'(l1_re_r[c][2*i+1]);
        l2_im_r[c][i] <= L2_W'(l1_im_r[c][2*i]) + L2_W'(l1_im_r[c][2*i+1]);
      end
      l3_re_r[c] <= L3_W'(l2_re_r[c][0]) + L3_W'(l2_re_r[c][1]);
      l3_im_r[c] <= L3_W'(l2_im_r[c][0]) + L3_W'(l2_im_r[c][1]);
    end
  end

  // stage 7: sums over the unique word
  uw_acc_t [2:0] acc_re_r;
  uw_acc_t [2:0] acc_im_r;
  logic          started_r;
  logic          check7_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 3; c++) begin
      if (sof_sum_r[2]) begin
        acc_re_r[c] <= UW_ACC_W'(l3_re_r[c]);
        acc_im_r[c] <= UW_ACC_W'(l3_im_r[c]);
      end else begin
        acc_re_r[c] <= acc_re_r[c] + UW_ACC_W'(l3_re_r[c]);
        acc_im_r[c] <= acc_im_r[c] + UW_ACC_W'(l3_im_r[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      check7_r  <= 1'b0;
    end else begin
      check7_r <= valid_sum_r[2] && end_sum_r[2] && (started_r || sof_sum_r[2]);
      if (valid_sum_r[2] && end_sum_r[2]) begin
        started_r <= 1'b0;
      end else if (sof_sum_r[2]) begin
        started_r <= 1'b1;
      end
    end
  end

  // stages 8 to 10: powers of the scaled sums
  mag_t [2:0]            mag_re_r;
  mag_t [2:0]            mag_im_r;
  logic [2:0][POW_W-1:0] sq_re_r;
  logic [2:0][POW_W-1:0] sq_im_r;
  logic [2:0][  POW_W:0] power_r;
  logic [2:0]            check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[1:0], check7_r};
    end
    for (int c = 0; c < 3; c++) begin
      mag_re_r[c] <= UW_MAG_W'(acc_re_r[c] >>> 8);
      mag_im_r[c] <= UW_MAG_W'(acc_im_r[c] >>> 8);
      sq_re_r[c]  <= $unsigned(POW_W'(mag_re_r[c]) * POW_W'(mag_re_r[c]));
      sq_im_r[c]  <= $unsigned(POW_W'(mag_im_r[c]) * POW_W'(mag_im_r[c]));
      power_r[c]  <= (POW_W + 1)'(sq_re_r[c]) + (POW_W + 1)'(sq_im_r[c]);
    end
  end

  // decision
  // In CMA a failure counts only after a failure on the unique word before, because a single
  // check fails now and then on noise at low Es/N0, and a restart there throws away a good
  // solution and turns the output phase under the tracking loop.
  logic counted;
  logic missed;
  logic fail;
  logic fail_r;
  logic miss_r;

  assign counted = check_r[2] && i_enable;
  assign missed  = power_r[1] > power_r[0] || power_r[2] > power_r[0];
  assign fail    = counted && missed && (i_dd || miss_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r <= 1'b0;
      miss_r <= 1'b0;
    end else begin
      fail_r <= fail;
      if (i_clear) begin
        miss_r <= 1'b0;
      end else if (counted) begin
        miss_r <= missed && !fail;
      end
    end
  end

  assign o_fail = fail_r;

`ifndef SYNTHESIS
  a_fail_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fail |-> $past(check_r[2]));
  a_cma_fail_after_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail && !i_dd |-> miss_r);
  a_clear_not_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !counted);
  a_check_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check7_r |-> $past(end_sum_r[2]));
`endif

endmodule
