module rdm_carrier_fll_est
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_abort,
    input  logic                                  i_settled,
    input  logic                                  i_valid,
    input  logic        [ WORD_SYMS-1:0][Z_W-1:0] i_z_re,
    input  logic        [ WORD_SYMS-1:0][Z_W-1:0] i_z_im,
    input  logic        [ WORD_SYMS-1:0]          i_known,
    input  logic                                  i_sof_any,
    input  logic                                  i_sof_in_step,
    input  logic        [WORD_IDX_W-1:0]          i_sof_at,
    output logic                                  o_valid,
    output logic signed [ FLL_EST_W-1:0]          o_est,
    output logic                                  o_void,
    output logic                                  o_sat
);

  localparam int TREE2_W = Z_W + 1;
  localparam int TREE3_W = Z_W + 2;
  localparam int TREE4_W = Z_W + 3;
  localparam int WIN_W = BLOCK_W + 2;
  localparam int PROD_W = BLOCK_W + WIN_W;
  localparam int CROSS_W = PROD_W + 1;
  localparam int TERM_W = CROSS_W - FLL_TERM_SHIFT;
  localparam int ACC_W = 32;
  localparam int CORDIC_W = ACC_W + 3;
  localparam int COUNT_W = 5;
  localparam int KTAB_W = 18;
  localparam int MAG1_W = Z_W;
  localparam int MAG2_W = Z_W + 1;
  localparam int MAG3_W = Z_W + 2;
  localparam int MAG4_W = Z_W + 3;
  localparam int LEVEL_W = BLOCK_W;
  localparam int RUN_LEVEL_W = LEVEL_W + COUNT_W;
  localparam int TEST_W = RUN_LEVEL_W + 3;
  // A run counts as signal when its known symbols average at least 2^SIGNAL_FLOOR_LOG2 in
  // |re| + |im| and its block sums keep COHERENT_NUM / 8 of that level.
  localparam int SIGNAL_FLOOR_LOG2 = 6;
  localparam int COHERENT_NUM = 5;
  localparam int FLOOR_SHIFT = SIGNAL_FLOOR_LOG2 + 3 - BLOCK_SHIFT;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic signed [ACC_W-1:0] ACC_MAX = signed'({1'b0, {(ACC_W - 1) {1'b1}}});
  localparam logic signed [ACC_W-1:0] ACC_MIN = signed'({1'b1, {(ACC_W - 1) {1'b0}}});
  localparam logic signed [BLOCK_W-1:0] BLOCK_ZERO = '0;
  localparam logic signed [WIN_W-1:0] WIN_ZERO = '0;
  localparam logic signed [WIN_W-1:0] WIN_LIMIT = WIN_W'(FLL_LAGS << (BLOCK_W - 2));

  // mean-lag normalization, K(n) = 2^20 / m(n) rounded
  function automatic logic [KTAB_W-1:0] lag_gain(int n);
    longint num;
    longint den;
    num = 0;
    den = 0;
    for (int d = 1; d <= FLL_LAGS; d++) begin
      if (d < n) begin
        num += longint'(d) * (longint'(n) - longint'(d));
        den += longint'(n) - longint'(d);
      end
    end
    lag_gain = num == 0 ? '0 : KTAB_W'(unsigned'(((longint'(1) << 18) * den + num) / (2 * num)));
  endfunction

  // run state and block alignment
  logic                           run_open_r;
  logic [WORD_IDX_W-1:0]          start_lane_r;
  logic [   COUNT_W-1:0]          blocks_r;
  logic [ WORD_SYMS-1:0][Z_W-1:0] prev_re_r;
  logic [ WORD_SYMS-1:0][Z_W-1:0] prev_im_r;
  logic [ WORD_SYMS-1:0]          prev_known_r;
  logic [ WORD_SYMS-1:0][Z_W-1:0] blk_re;
  logic [ WORD_SYMS-1:0][Z_W-1:0] blk_im;
  logic                           blk_full;

  always_comb begin
    blk_full = 1'b1;
    for (int s = 0; s < WORD_SYMS; s++) begin
      int lane;
      lane = int'(start_lane_r) + s;
      if (lane < WORD_SYMS) begin
        blk_re[s] = prev_re_r[lane];
        blk_im[s] = prev_im_r[lane];
        blk_full  = blk_full && prev_known_r[lane];
      end else begin
        blk_re[s] = i_z_re[lane-WORD_SYMS];
        blk_im[s] = i_z_im[lane-WORD_SYMS];
        blk_full  = blk_full && i_known[lane-WORD_SYMS];
      end
    end
  end

  logic                          e1_block_r;
  logic                          e1_end_r;
  logic                          e1_first_r;
  logic [  COUNT_W-1:0]          e1_count_r;
  logic [WORD_SYMS-1:0][Z_W-1:0] e1_re_r;
  logic [WORD_SYMS-1:0][Z_W-1:0] e1_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_open_r   <= 1'b0;
      start_lane_r <= '0;
      blocks_r     <= '0;
      e1_block_r   <= 1'b0;
      e1_end_r     <= 1'b0;
    end else begin
      e1_block_r <= 1'b0;
      e1_end_r   <= 1'b0;
      if (i_abort) begin
        run_open_r <= 1'b0;
      end else if (i_valid && i_sof_any) begin
        // a data field shorter than a block puts the next frame start in the word that would
        // close the run, so an in-step start closes it with the blocks so far
        e1_end_r     <= run_open_r && i_sof_in_step && blocks_r != '0;
        // a frame that is not in step (the first after a search, or one started at a false
        // peak) may be misplaced while timing settles, so it opens no run, and neither does a
        // frame that may hold words steered before the last pull-in update
        run_open_r   <= i_sof_in_step && i_settled;
        start_lane_r <= i_sof_at;
        blocks_r     <= '0;
      end else if (i_valid && run_open_r) begin
        if (blk_full) begin
          e1_block_r <= 1'b1;
          blocks_r   <= blocks_r == COUNT_MAX ? COUNT_MAX : blocks_r + COUNT_W'(1'b1);
        end else begin
          e1_end_r   <= blocks_r != '0;
          run_open_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prev_re_r    <= i_z_re;
      prev_im_r    <= i_z_im;
      prev_known_r <= i_known;
    end
    e1_first_r <= blocks_r == '0;
    e1_count_r <= blocks_r;
    e1_re_r    <= blk_re;
    e1_im_r    <= blk_im;
  end

  // block sum tree
  logic        [        2:0] tree_block_r;
  logic        [        2:0] tree_end_r;
  logic        [        2:0] tree_first_r;
  logic        [COUNT_W-1:0] tree_count_r [3];
  logic signed [TREE2_W-1:0] t2_re_r      [4];
  logic signed [TREE2_W-1:0] t2_im_r      [4];
  logic signed [TREE3_W-1:0] t3_re_r      [2];
  logic signed [TREE3_W-1:0] t3_im_r      [2];
  logic signed [BLOCK_W-1:0] b_re_r;
  logic signed [BLOCK_W-1:0] b_im_r;
  logic signed [TREE4_W-1:0] sum_re;
  logic signed [TREE4_W-1:0] sum_im;

  assign sum_re = TREE4_W'(t3_re_r[0]) + TREE4_W'(t3_re_r[1]);
  assign sum_im = TREE4_W'(t3_im_r[0]) + TREE4_W'(t3_im_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_block_r <= '0;
      tree_end_r   <= '0;
    end else begin
      tree_block_r <= {tree_block_r[1:0], e1_block_r};
      tree_end_r   <= {tree_end_r[1:0], e1_end_r};
    end
  end

  always_ff @(posedge i_clk) begin
    tree_first_r    <= {tree_first_r[1:0], e1_first_r};
    tree_count_r[0] <= e1_count_r;
    tree_count_r[1] <= tree_count_r[0];
    tree_count_r[2] <= tree_count_r[1];
    for (int p = 0; p < 4; p++) begin
      t2_re_r[p] <= TREE2_W'(signed'(e1_re_r[2*p])) + TREE2_W'(signed'(e1_re_r[2*p+1]));
      t2_im_r[p] <= TREE2_W'(signed'(e1_im_r[2*p])) + TREE2_W'(signed'(e1_im_r[2*p+1]));
    end
    for (int p = 0; p < 2; p++) begin
      t3_re_r[p] <= TREE3_W'(t2_re_r[2*p]) + TREE3_W'(t2_re_r[2*p+1]);
      t3_im_r[p] <= TREE3_W'(t2_im_r[2*p]) + TREE3_W'(t2_im_r[2*p+1]);
    end
    b_re_r <= BLOCK_W'(sum_re >>> BLOCK_SHIFT);
    b_im_r <= BLOCK_W'(sum_im >>> BLOCK_SHIFT);
  end

  // symbol and block levels, |re| + |im|, alongside the block sums
  function automatic logic [MAG1_W-1:0] abs_z(logic [Z_W-1:0] value);
    abs_z = value[Z_W-1] ? -value : value;
  endfunction

  function automatic logic [LEVEL_W-1:0] abs_block(logic [BLOCK_W-1:0] value);
    abs_block = value[BLOCK_W-1] ? -value : value;
  endfunction

  logic [ MAG2_W-1:0] m2_r           [4];
  logic [ MAG3_W-1:0] m3_r           [2];
  logic [ MAG4_W-1:0] mag_sum;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_pipe_r   [4];
  logic [LEVEL_W-1:0] coherent_pipe_r[4];

  assign mag_sum = MAG4_W'(m3_r[0]) + MAG4_W'(m3_r[1]);

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 4; p++) begin
      m2_r[p] <= MAG2_W'(abs_z(e1_re_r[2*p])) + MAG2_W'(abs_z(e1_im_r[2*p])) +
          MAG2_W'(abs_z(e1_re_r[2*p+1])) + MAG2_W'(abs_z(e1_im_r[2*p+1]));
    end
    for (int p = 0; p < 2; p++) begin
      m3_r[p] <= MAG3_W'(m2_r[2*p]) + MAG3_W'(m2_r[2*p+1]);
    end
    level_r            <= LEVEL_W'(mag_sum >> BLOCK_SHIFT);
    level_pipe_r[0]    <= level_r;
    coherent_pipe_r[0] <= abs_block(unsigned'(b_re_r)) + abs_block(unsigned'(b_im_r));
    for (int m = 1; m < 4; m++) begin
      level_pipe_r[m]    <= level_pipe_r[m-1];
      coherent_pipe_r[m] <= coherent_pipe_r[m-1];
    end
  end

  // lag window, kept as a running sum
  logic signed [BLOCK_W-1:0] hist_re_r    [FLL_LAGS];
  logic signed [BLOCK_W-1:0] hist_im_r    [FLL_LAGS];
  logic                      w1_block_r;
  logic                      w1_end_r;
  logic                      w1_first_r;
  logic        [COUNT_W-1:0] w1_count_r;
  logic signed [BLOCK_W-1:0] w1_re_r;
  logic signed [BLOCK_W-1:0] w1_im_r;
  logic signed [  WIN_W-1:0] w1_diff_re_r;
  logic signed [  WIN_W-1:0] w1_diff_im_r;
  logic signed [BLOCK_W-1:0] leave_re;
  logic signed [BLOCK_W-1:0] leave_im;

  assign leave_re = tree_first_r[2] ? BLOCK_ZERO : hist_re_r[FLL_LAGS-1];
  assign leave_im = tree_first_r[2] ? BLOCK_ZERO : hist_im_r[FLL_LAGS-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_block_r <= 1'b0;
      w1_end_r   <= 1'b0;
    end else begin
      w1_block_r <= tree_block_r[2];
      w1_end_r   <= tree_end_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (tree_block_r[2]) begin
      hist_re_r[0] <= b_re_r;
      hist_im_r[0] <= b_im_r;
      for (int d = 1; d < FLL_LAGS; d++) begin
        hist_re_r[d] <= tree_first_r[2] ? BLOCK_ZERO : hist_re_r[d-1];
        hist_im_r[d] <= tree_first_r[2] ? BLOCK_ZERO : hist_im_r[d-1];
      end
    end
    w1_first_r   <= tree_first_r[2];
    w1_count_r   <= tree_count_r[2];
    w1_re_r      <= b_re_r;
    w1_im_r      <= b_im_r;
    w1_diff_re_r <= WIN_W'(b_re_r) - WIN_W'(leave_re);
    w1_diff_im_r <= WIN_W'(b_im_r) - WIN_W'(leave_im);
  end

  logic signed [  WIN_W-1:0] win_re_r;
  logic signed [  WIN_W-1:0] win_im_r;
  logic                      w2_block_r;
  logic                      w2_end_r;
  logic                      w2_first_r;
  logic        [COUNT_W-1:0] w2_count_r;
  logic signed [BLOCK_W-1:0] w2_re_r;
  logic signed [BLOCK_W-1:0] w2_im_r;
  logic signed [  WIN_W-1:0] w2_win_re_r;
  logic signed [  WIN_W-1:0] w2_win_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_block_r <= 1'b0;
      w2_end_r   <= 1'b0;
    end else begin
      w2_block_r <= w1_block_r;
      w2_end_r   <= w1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w1_block_r) begin
      win_re_r <= w1_first_r ? w1_diff_re_r : win_re_r + w1_diff_re_r;
      win_im_r <= w1_first_r ? w1_diff_im_r : win_im_r + w1_diff_im_r;
    end
    w2_first_r  <= w1_first_r;
    w2_count_r  <= w1_count_r;
    w2_re_r     <= w1_re_r;
    w2_im_r     <= w1_im_r;
    w2_win_re_r <= w1_first_r ? WIN_ZERO : win_re_r;
    w2_win_im_r <= w1_first_r ? WIN_ZERO : win_im_r;
  end

  // block products
  logic                      p1_block_r;
  logic                      p1_end_r;
  logic                      p1_first_r;
  logic        [COUNT_W-1:0] p1_count_r;
  logic signed [ PROD_W-1:0] p_rr_r;
  logic signed [ PROD_W-1:0] p_ii_r;
  logic signed [ PROD_W-1:0] p_ir_r;
  logic signed [ PROD_W-1:0] p_ri_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_block_r <= 1'b0;
      p1_end_r   <= 1'b0;
    end else begin
      p1_block_r <= w2_block_r;
      p1_end_r   <= w2_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_first_r <= w2_first_r;
    p1_count_r <= w2_count_r;
    p_rr_r     <= PROD_W'(w2_re_r) * PROD_W'(w2_win_re_r);
    p_ii_r     <= PROD_W'(w2_im_r) * PROD_W'(w2_win_im_r);
    p_ir_r     <= PROD_W'(w2_im_r) * PROD_W'(w2_win_re_r);
    p_ri_r     <= PROD_W'(w2_re_r) * PROD_W'(w2_win_im_r);
  end

  logic                      p2_block_r;
  logic                      p2_end_r;
  logic                      p2_first_r;
  logic        [COUNT_W-1:0] p2_count_r;
  logic signed [ TERM_W-1:0] p2_re_r;
  logic signed [ TERM_W-1:0] p2_im_r;
  logic signed [CROSS_W-1:0] cross_re;
  logic signed [CROSS_W-1:0] cross_im;

  assign cross_re = CROSS_W'(p_rr_r) + CROSS_W'(p_ii_r);
  assign cross_im = CROSS_W'(p_ir_r) - CROSS_W'(p_ri_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_block_r <= 1'b0;
      p2_end_r   <= 1'b0;
    end else begin
      p2_block_r <= p1_block_r;
      p2_end_r   <= p1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_first_r <= p1_first_r;
    p2_count_r <= p1_count_r;
    p2_re_r    <= TERM_W'(cross_re >>> FLL_TERM_SHIFT);
    p2_im_r    <= TERM_W'(cross_im >>> FLL_TERM_SHIFT);
  end

  // run sum, saturating
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic signed [  ACC_W:0] acc_re_nxt;
  logic signed [  ACC_W:0] acc_im_nxt;
  logic                    acc_re_sat;
  logic                    acc_im_sat;

  assign acc_re_nxt = p2_first_r ? (ACC_W + 1)'(p2_re_r) : (ACC_W + 1)'(acc_re_r) + (ACC_W + 1)'(p2_re_r);
  assign acc_im_nxt = p2_first_r ? (ACC_W + 1)'(p2_im_r) : (ACC_W + 1)'(acc_im_r) + (ACC_W + 1)'(p2_im_r);
  assign acc_re_sat = acc_re_nxt > (ACC_W + 1)'(ACC_MAX) || acc_re_nxt < (ACC_W + 1)'(ACC_MIN);
  assign acc_im_sat = acc_im_nxt > (ACC_W + 1)'(ACC_MAX) || acc_im_nxt < (ACC_W + 1)'(ACC_MIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
      o_sat    <= 1'b0;
    end else begin
      o_sat <= p2_block_r && (acc_re_sat || acc_im_sat);
      if (p2_block_r) begin
        acc_re_r <= acc_re_nxt > (ACC_W + 1)'(ACC_MAX) ? ACC_MAX
                  : acc_re_nxt < (ACC_W + 1)'(ACC_MIN) ? ACC_MIN : ACC_W'(acc_re_nxt);
        acc_im_r <= acc_im_nxt > (ACC_W + 1)'(ACC_MAX) ? ACC_MAX
                  : acc_im_nxt < (ACC_W + 1)'(ACC_MIN) ? ACC_MIN : ACC_W'(acc_im_nxt);
      end
    end
  end

  // run levels, restarted with block 0 as the run sum
  logic [RUN_LEVEL_W-1:0] run_coherent_r;
  logic [RUN_LEVEL_W-1:0] run_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_coherent_r <= '0;
      run_level_r    <= '0;
    end else if (p2_block_r) begin
      run_coherent_r <= (p2_first_r ? '0 : run_coherent_r) + RUN_LEVEL_W'(coherent_pipe_r[3]);
      run_level_r    <= (p2_first_r ? '0 : run_level_r) + RUN_LEVEL_W'(level_pipe_r[3]);
    end
  end

  // A run over a fade holds symbols at the arithmetic floor, or noise without a common phase,
  // and the CORDIC would return an arbitrary angle for its sum. Such a run gives no estimate.
  logic [TEST_W-1:0] floor_level;
  logic              run_signal;

  assign floor_level = TEST_W'(p2_count_r) << FLOOR_SHIFT;
  assign run_signal = TEST_W'(run_level_r) >= floor_level
      && (TEST_W'(run_coherent_r) << 3) >= TEST_W'(run_level_r) * TEST_W'(unsigned'(COHERENT_NUM));

  // angle of the run sum
  logic                       v_valid;
  logic signed [CORDIC_W-1:0] v_x;
  logic signed [CORDIC_W-1:0] v_y;
  logic        [ ANGLE_W-1:0] v_angle;
  logic        [ COUNT_W-1:0] v_count_r[CORDIC_LAT];
  logic                       run_done;

  assign run_done = p2_end_r && p2_count_r >= COUNT_W'(2'd2) && run_signal;

  // a run of two blocks or more without signal, in the clock its estimate would have come
  localparam int VOID_LAT = CORDIC_LAT + 2;
  logic [VOID_LAT-1:0] void_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      void_r <= '0;
    end else begin
      void_r <= {void_r[VOID_LAT-2:0], p2_end_r && p2_count_r >= COUNT_W'(2'd2) && !run_signal};
    end
  end

  assign o_void = void_r[VOID_LAT-1];

  rdm_carrier_cordic #(
      .VECTORING(1'b1),
      .DATA_W   (ACC_W),
      .GUARD    (0),
      .WORK_W   (CORDIC_W)
  ) u_vector (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(run_done),
      .i_x    (acc_re_r),
      .i_y    (acc_im_r),
      .i_angle(16'd0),
      .o_x    (v_x),
      .o_y    (v_y),
      .o_angle(v_angle),
      .o_valid(v_valid)
  );

  always_ff @(posedge i_clk) begin
    v_count_r[0] <= p2_count_r;
    for (int m = 1; m < CORDIC_LAT; m++) begin
      v_count_r[m] <= v_count_r[m-1];
    end
  end

  // normalization by the mean lag
  logic                      n1_valid_r;
  logic signed [ANGLE_W-1:0] n1_angle_r;
  logic        [ KTAB_W-1:0] n1_gain_r;
  logic        [ KTAB_W-1:0] gain_table [32];

  always_comb begin
    for (int n = 0; n < 32; n++) begin
      gain_table[n] = lag_gain(n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n1_valid_r <= 1'b0;
      o_valid    <= 1'b0;
    end else begin
      n1_valid_r <= v_valid;
      o_valid    <= n1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    n1_angle_r <= signed'(v_angle);
    n1_gain_r <= gain_table[v_count_r[CORDIC_LAT-1]];
    o_est      <= FLL_EST_W'((ANGLE_W + KTAB_W + 1)'(n1_angle_r)
                             * (ANGLE_W + KTAB_W + 1)'(signed'({1'b0, n1_gain_r})) >>> 16);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_vector;
  assign unused_vector = ^{v_x, v_y};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // a word forms a block or closes the run, never both
  a_end_after_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e1_end_r |-> !e1_block_r);

  // a block sum stays within 2^14, so the lag window within FLL_LAGS times that
  a_window_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w2_block_r |-> (w2_win_re_r <= WIN_LIMIT && w2_win_re_r >= -WIN_LIMIT
                    && w2_win_im_r <= WIN_LIMIT && w2_win_im_r >= -WIN_LIMIT));

  // a run end leaves the products stage only behind one entering it
  a_end_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_end_r |-> $past(p1_end_r));
`endif

endmodule
