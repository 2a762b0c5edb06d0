module rdm_demap_mer
  import rdm_pkg::*;
  import rdm_demap_recip_pkg::*;
#(
    localparam int SHIFT_W = 4
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic        [          4:0] i_mer_win,
    input  logic                        i_nvar_override,
    input  logic        [         15:0] i_nvar,
    input  logic                        i_valid,
    input  sym_t        [WORD_SYMS-1:0] i_syms,
    input  sym_t        [WORD_SYMS-1:0] i_decs,
    input  logic        [WORD_SYMS-1:0] i_data,
    output logic        [  RECIP_W-1:0] o_recip,
    output logic        [  SHIFT_W-1:0] o_shift,
    output demap_stat_t                 o_stat,
    output logic                        o_done,
    output logic                        o_nvar_sat
);

  localparam int WIN_MIN = 3;
  localparam int WIN_MAX = 16;
  localparam int WIN_W = 5;
  localparam int WIN_CNT_W = WIN_MAX + 1;
  localparam int RANK_W = $clog2(WORD_SYMS + 1);
  localparam int ERR_W = SYM_W + 1;
  localparam int SQ_W = 2 * ERR_W - 2;
  localparam int POW_W = SQ_W + 1;
  localparam int SUM_W = POW_W + $clog2(WORD_SYMS);
  localparam int PART_W = 25;
  localparam int ACC_W = 2 * PART_W;
  localparam int NVAR_W = 16;
  localparam logic [WIN_W-1:0] NVAR_SHIFT = WIN_W'(10);
  localparam logic [SHIFT_W-1:0] NORM_TOP = SHIFT_W'(NVAR_W - 1);
  localparam logic [WIN_CNT_W-1:0] WIN_ONE = WIN_CNT_W'(1);
  localparam int NVAR_RESET = 1 << 14;
  localparam int NSUM = 4;
  localparam logic [WIN_W-1:0] WIN_LO = WIN_W'(WIN_MIN);
  localparam logic [WIN_W-1:0] WIN_HI = WIN_W'(WIN_MAX);

  // sum index: error and signal power, current and next window
  localparam int ERR_CUR = 0;
  localparam int ERR_NXT = 1;
  localparam int SIG_CUR = 2;
  localparam int SIG_NXT = 3;

  // window position
  logic [    WIN_W-1:0] win_cfg;
  logic [    WIN_W-1:0] win_len_r;
  logic [    WIN_W-1:0] win_len;
  logic [WIN_CNT_W-1:0] win_count_r;
  logic [WIN_CNT_W-1:0] win_sum;
  logic [WIN_CNT_W-1:0] win_size;
  logic [   RANK_W-1:0] win_left;
  logic [   RANK_W-1:0] data_count;
  logic [   RANK_W-1:0] rank        [WORD_SYMS];
  logic                 close;

  always_comb begin
    if (i_mer_win < WIN_LO) begin
      win_cfg = WIN_LO;
    end else if (i_mer_win > WIN_HI) begin
      win_cfg = WIN_HI;
    end else begin
      win_cfg = i_mer_win;
    end
  end

  always_comb begin
    data_count = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      rank[s] = data_count;
      data_count = data_count + RANK_W'(i_data[s]);
    end
  end

  // a window holds at least one word of symbols, so it closes at most once per word
  assign win_len = (win_count_r == '0) ? win_cfg : win_len_r;
  assign win_size = WIN_ONE << win_len;
  assign win_sum = win_count_r + WIN_CNT_W'(data_count);
  assign close = i_valid & win_sum[win_len];
  assign win_left = RANK_W'(win_size - win_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_count_r <= '0;
      win_len_r   <= WIN_LO;
    end else if (i_valid) begin
      win_count_r <= win_sum & (win_size - 1'b1);
      win_len_r   <= close ? win_cfg : win_len;
    end
  end

  // stage 1: errors against the hard decisions and window membership
  logic signed [ERR_W-1:0] err_re_r [WORD_SYMS];
  logic signed [ERR_W-1:0] err_im_r [WORD_SYMS];
  logic signed [ERR_W-1:0] dec_re_r [WORD_SYMS];
  logic signed [ERR_W-1:0] dec_im_r [WORD_SYMS];
  logic [WORD_SYMS-1:0]    cur_r1;
  logic [WORD_SYMS-1:0]    nxt_r1;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      err_re_r[s] <= ERR_W'(i_syms[s].re) - ERR_W'(i_decs[s].re);
      err_im_r[s] <= ERR_W'(i_syms[s].im) - ERR_W'(i_decs[s].im);
      dec_re_r[s] <= ERR_W'(i_decs[s].re);
      dec_im_r[s] <= ERR_W'(i_decs[s].im);
      cur_r1[s]   <= i_valid & i_data[s] & (~close | (rank[s] < win_left));
      nxt_r1[s]   <= i_valid & i_data[s] & close & (rank[s] >= win_left);
    end
  end

  // stage 2: squares
  logic [     SQ_W-1:0] sq_re_r [WORD_SYMS];
  logic [     SQ_W-1:0] sq_im_r [WORD_SYMS];
  logic [     SQ_W-1:0] dsq_re_r[WORD_SYMS];
  logic [     SQ_W-1:0] dsq_im_r[WORD_SYMS];
  logic [WORD_SYMS-1:0] cur_r2;
  logic [WORD_SYMS-1:0] nxt_r2;

  // the error magnitude is at most 45,056, so its square fits SQ_W bits
  function automatic logic [SQ_W-1:0] square(input logic signed [ERR_W-1:0] value);
    /* verilator lint_off UNUSEDSIGNAL */
    // the top two bits of the square are always zero
    logic signed [2*ERR_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    product = value * value;
    return product[SQ_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      sq_re_r[s]  <= square(err_re_r[s]);
      sq_im_r[s]  <= square(err_im_r[s]);
      dsq_re_r[s] <= square(dec_re_r[s]);
      dsq_im_r[s] <= square(dec_im_r[s]);
    end
    cur_r2 <= cur_r1;
    nxt_r2 <= nxt_r1;
  end

  // stage 3: symbol powers, split by window
  logic [POW_W-1:0] pow_r[NSUM][WORD_SYMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      pow_r[ERR_CUR][s] <= cur_r2[s] ? POW_W'(sq_re_r[s]) + POW_W'(sq_im_r[s]) : '0;
      pow_r[ERR_NXT][s] <= nxt_r2[s] ? POW_W'(sq_re_r[s]) + POW_W'(sq_im_r[s]) : '0;
      pow_r[SIG_CUR][s] <= cur_r2[s] ? POW_W'(dsq_re_r[s]) + POW_W'(dsq_im_r[s]) : '0;
      pow_r[SIG_NXT][s] <= nxt_r2[s] ? POW_W'(dsq_re_r[s]) + POW_W'(dsq_im_r[s]) : '0;
    end
  end

  // stages 4 to 6: adder trees
  logic [SUM_W-1:0] tree4_r[NSUM] [4];
  logic [SUM_W-1:0] tree5_r[NSUM] [2];
  logic [SUM_W-1:0] tree6_r[NSUM];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NSUM; k++) begin
      for (int j = 0; j < 4; j++) begin
        tree4_r[k][j] <= SUM_W'(pow_r[k][2*j]) + SUM_W'(pow_r[k][2*j+1]);
      end
      for (int j = 0; j < 2; j++) begin
        tree5_r[k][j] <= tree4_r[k][2*j] + tree4_r[k][2*j+1];
      end
      tree6_r[k] <= tree5_r[k][0] + tree5_r[k][1];
    end
  end

  // window control alongside the data
  localparam int CTL_STAGES = 6;

  logic [CTL_STAGES-1:0] valid_pipe_r;
  logic [CTL_STAGES-1:0] close_pipe_r;
  logic [     WIN_W-1:0] len_pipe_r   [CTL_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
      close_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[CTL_STAGES-2:0], i_valid};
      close_pipe_r <= {close_pipe_r[CTL_STAGES-2:0], close};
    end
  end

  always_ff @(posedge i_clk) begin
    len_pipe_r[0] <= win_len;
    for (int k = 1; k < CTL_STAGES; k++) begin
      len_pipe_r[k] <= len_pipe_r[k-1];
    end
  end

  // stage 7: window sums in two halves with the carry kept aside, folded on the close
  logic                         valid6;
  logic                         close6;
  logic [      1:0][PART_W-1:0] acc_lo_r;
  logic [      1:0][PART_W-1:0] acc_hi_r;
  logic [      1:0]             acc_carry_r;
  logic [      1:0][  PART_W:0] lo_sum;
  logic [      1:0][PART_W-1:0] hi_sum;
  logic [      1:0][PART_W-1:0] fold_lo_r;
  logic [      1:0][PART_W-1:0] fold_hi_r;
  logic [      1:0]             fold_carry_r;
  logic                         fold_valid_r;
  logic [WIN_W-1:0]             fold_len_r;

  // the sums take only words that were valid, because the trees still hold stale data after reset
  assign valid6 = valid_pipe_r[CTL_STAGES-1];
  assign close6 = close_pipe_r[CTL_STAGES-1];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      lo_sum[k] = {1'b0, acc_lo_r[k]} + {1'b0, tree6_r[2*k][PART_W-1:0]};
      hi_sum[k] = acc_hi_r[k] + PART_W'(tree6_r[2*k][SUM_W-1:PART_W]) + PART_W'(acc_carry_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < 2; k++) begin
        acc_lo_r[k]    <= '0;
        acc_hi_r[k]    <= '0;
        acc_carry_r[k] <= 1'b0;
      end
      fold_valid_r <= 1'b0;
    end else begin
      fold_valid_r <= close6;
      for (int k = 0; k < 2; k++) begin
        if (close6) begin
          acc_lo_r[k]    <= tree6_r[2*k+1][PART_W-1:0];
          acc_hi_r[k]    <= PART_W'(tree6_r[2*k+1][SUM_W-1:PART_W]);
          acc_carry_r[k] <= 1'b0;
        end else if (valid6) begin
          acc_lo_r[k]    <= lo_sum[k][PART_W-1:0];
          acc_hi_r[k]    <= hi_sum[k];
          acc_carry_r[k] <= lo_sum[k][PART_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (close6) begin
      for (int k = 0; k < 2; k++) begin
        fold_lo_r[k]    <= lo_sum[k][PART_W-1:0];
        fold_hi_r[k]    <= hi_sum[k];
        fold_carry_r[k] <= lo_sum[k][PART_W];
      end
      fold_len_r <= len_pipe_r[CTL_STAGES-1];
    end
  end

  // stage 8: full sums and the report
  logic [ACC_W-1:0] err_sum_r;
  logic [WIN_W-1:0] nvar_len_r;
  logic             nvar_valid_r;
  logic [CNT_W-1:0] mer_err_r;
  logic [CNT_W-1:0] mer_sig_r;
  logic             done_r;
  logic [ACC_W-1:0] err_full;
  /* verilator lint_off UNUSEDSIGNAL */
  // the signal sum is reported to 2^16 only
  logic [ACC_W-1:0] sig_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign err_full = {fold_hi_r[0] + PART_W'(fold_carry_r[0]), fold_lo_r[0]};
  assign sig_full = {fold_hi_r[1] + PART_W'(fold_carry_r[1]), fold_lo_r[1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mer_err_r    <= '0;
      mer_sig_r    <= '0;
      done_r       <= 1'b0;
      nvar_valid_r <= 1'b0;
    end else begin
      done_r       <= fold_valid_r;
      nvar_valid_r <= fold_valid_r;
      if (fold_valid_r) begin
        mer_err_r <= err_full[CNT_W+15:16];
        mer_sig_r <= sig_full[CNT_W+15:16];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold_valid_r) begin
      err_sum_r  <= err_full;
      nvar_len_r <= fold_len_r;
    end
  end

  // stage 9: mean error power in UQ2.14
  logic [ACC_W-1:0] mean_r;
  logic             mean_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_valid_r <= 1'b0;
    end else begin
      mean_valid_r <= nvar_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (nvar_valid_r) begin
      mean_r <= err_sum_r >> (nvar_len_r + NVAR_SHIFT);
    end
  end

  // stage 10: saturated estimate
  logic [NVAR_W-1:0] nvar_est_r;
  logic              nvar_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nvar_est_r <= NVAR_W'(NVAR_RESET);
      nvar_sat_r <= 1'b0;
    end else begin
      nvar_sat_r <= mean_valid_r && mean_r[ACC_W-1:NVAR_W] != '0;
      if (mean_valid_r) begin
        nvar_est_r <= (mean_r[ACC_W-1:NVAR_W] != '0) ? '1 : mean_r[NVAR_W-1:0];
      end
    end
  end

  // stage 11: variance in use and its reciprocal
  logic [       NVAR_W-1:0] nvar_sel;
  logic [       NVAR_W-1:0] nvar_pos;
  /* verilator lint_off UNUSEDSIGNAL */
  // the leading one and the bits below the table index drop out
  logic [       NVAR_W-1:0] nvar_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      SHIFT_W-1:0] lead;
  logic [RECIP_INDEX_W-1:0] recip_index;
  logic [       NVAR_W-1:0] nvar_sel_r;
  logic [      RECIP_W-1:0] recip_r;
  logic [      SHIFT_W-1:0] shift_r;

  assign nvar_sel = i_nvar_override ? i_nvar : nvar_est_r;
  assign nvar_pos = (nvar_sel == '0) ? NVAR_W'(1) : nvar_sel;

  always_comb begin
    lead = '0;
    for (int b = 0; b < NVAR_W; b++) begin
      if (nvar_pos[b]) lead = b[SHIFT_W-1:0];
    end
  end

  assign nvar_norm   = nvar_pos << (NORM_TOP - lead);
  assign recip_index = nvar_norm[NVAR_W-2-:RECIP_INDEX_W];

  always_ff @(posedge i_clk) begin
    recip_r <= RECIP_TABLE[recip_index];
    shift_r <= lead;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nvar_sel_r <= NVAR_W'(NVAR_RESET);
    end else begin
      nvar_sel_r <= nvar_sel;
    end
  end

  assign o_recip = recip_r;
  assign o_shift = shift_r;
  assign o_stat.mer_sig = mer_sig_r;
  assign o_stat.mer_err = mer_err_r;
  assign o_stat.nvar = nvar_sel_r;
  assign o_done = done_r;
  assign o_nvar_sat = nvar_sat_r;

`ifndef SYNTHESIS
  a_window_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_count_r < win_size);

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    win_len_r >= WIN_LO && win_len_r <= WIN_HI);

  // the exact sums need at most 48 bits, so the reports never lose a bit
  a_sum_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fold_valid_r |-> err_full[ACC_W-1:CNT_W+16] == '0 && sig_full[ACC_W-1:CNT_W+16] == '0);
`endif

endmodule
