module rdm_eq_update
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_filtered,
    input  window_t                           i_window,
    input  logic                              i_valid,
    input  errs_t                             i_err,
    input  logic                              i_dd,
    input  logic    [                    3:0] i_cma_shift,
    input  logic    [                    3:0] i_dd_shift,
    input  logic                              i_write_ok,
    input  logic                              i_load,
    input  logic    [       EQ_TAP_SEL_W-1:0] i_tap_sel,
    output taps_t                             o_taps,
    output sym_t                              o_tap,
    output logic    [$clog2(2*EQ_TAPS+1)-1:0] o_sat
);

  localparam int GP_W = SYM_W + ERR_W;
  localparam int GS_W = GP_W + 1;
  localparam int G_W = GS_W + 3;
  localparam int DELTA_W = G_W + 4;
  localparam int NEXT_W = DELTA_W + 1;
  localparam int STAGES = 5;
  localparam int SAT_CNT_W = $clog2(2 * EQ_TAPS + 1);
  localparam int SLOT_W = $clog2(ERR_SLOTS);

  typedef logic signed [GP_W-1:0] gp_t;
  typedef logic signed [G_W-1:0] g_t;

  // points of the filtered words, shifted with each filtered word
  // packed, so that synthesis keeps the delay in registers rather than inferring a memory
  window_t [GRAD_DELAY-1:0] window_r;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      window_r[0] <= i_window;
      for (int i = 1; i < GRAD_DELAY; i++) begin
        window_r[i] <= window_r[i-1];
      end
    end
  end

  // error store, one entry per word in flight
  // errors leave the error pipeline on the clock and are taken when the 16th later word is
  // filtered, so the store is indexed by the word count modulo 16 on both sides
  errs_t [ERR_SLOTS-1:0] store_err_r;
  logic  [ERR_SLOTS-1:0] store_dd_r;
  logic  [   SLOT_W-1:0] write_slot_r;
  logic  [   SLOT_W-1:0] read_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r <= '0;
      read_slot_r  <= '0;
    end else begin
      if (i_valid) begin
        write_slot_r <= write_slot_r + 1'b1;
      end
      if (i_filtered) begin
        read_slot_r <= read_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      store_err_r[write_slot_r] <= i_err;
      store_dd_r[write_slot_r]  <= i_dd;
    end
  end

  // next error, read one filtered word ahead to keep the store mux out of the products
  // at the top word rate the error is still on its way in when it is read, so it is bypassed
  logic  [SLOT_W-1:0] next_slot;
  logic               bypass;
  errs_t              next_err_r;
  logic               next_dd_r;

  assign next_slot = read_slot_r + 1'b1;
  assign bypass    = i_valid && write_slot_r == next_slot;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      next_err_r <= bypass ? i_err : store_err_r[next_slot];
      next_dd_r  <= bypass ? i_dd : store_dd_r[next_slot];
    end
  end

  errs_t err;
  sym_t [WIN_PTS-1:0] points;

  assign err    = next_err_r;
  assign points = window_r[GRAD_DELAY-1];

  // mode of the word in each stage
  logic [STAGES-1:0] dd_r;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      dd_r <= {dd_r[STAGES-2:0], next_dd_r};
    end
  end

  // products of the error and the conjugate point
  gp_t [WORD_SYMS-1:0][EQ_TAPS-1:0] rr_r;
  gp_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ii_r;
  gp_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ir_r;
  gp_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ri_r;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        for (int k = 0; k < EQ_TAPS; k++) begin
          rr_r[s][k] <= GP_W'(err[s].re) * GP_W'(points[15+2*s-k].re);
          ii_r[s][k] <= GP_W'(err[s].im) * GP_W'(points[15+2*s-k].im);
          ir_r[s][k] <= GP_W'(err[s].im) * GP_W'(points[15+2*s-k].re);
          ri_r[s][k] <= GP_W'(err[s].re) * GP_W'(points[15+2*s-k].im);
        end
      end
    end
  end

  // sums over the symbols
  g_t [WORD_SYMS-1:0][EQ_TAPS-1:0] gre_r;
  g_t [WORD_SYMS-1:0][EQ_TAPS-1:0] gim_r;
  g_t [          3:0][EQ_TAPS-1:0] l1_re_r;
  g_t [          3:0][EQ_TAPS-1:0] l1_im_r;
  g_t [          1:0][EQ_TAPS-1:0] l2_re_r;
  g_t [          1:0][EQ_TAPS-1:0] l2_im_r;
  g_t [  EQ_TAPS-1:0]              grad_re_r;
  g_t [  EQ_TAPS-1:0]              grad_im_r;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        for (int s = 0; s < WORD_SYMS; s++) begin
          gre_r[s][k] <= G_W'(rr_r[s][k]) + G_W'(ii_r[s][k]);
          gim_r[s][k] <= G_W'(ir_r[s][k]) - G_W'(ri_r[s][k]);
        end
        for (int i = 0; i < 4; i++) begin
          l1_re_r[i][k] <= gre_r[2*i][k] + gre_r[2*i+1][k];
          l1_im_r[i][k] <= gim_r[2*i][k] + gim_r[2*i+1][k];
        end
        for (int i = 0; i < 2; i++) begin
          l2_re_r[i][k] <= l1_re_r[2*i][k] + l1_re_r[2*i+1][k];
          l2_im_r[i][k] <= l1_im_r[2*i][k] + l1_im_r[2*i+1][k];
        end
        grad_re_r[k] <= l2_re_r[0][k] + l2_re_r[1][k];
        grad_im_r[k] <= l2_im_r[0][k] + l2_im_r[1][k];
      end
    end
  end

  // step and accumulate
  logic [3:0] shift;

  assign shift = dd_r[STAGES-1] ? i_dd_shift : i_cma_shift;

  localparam logic signed [NEXT_W-1:0] AccMax = NEXT_W'((64'sd1 <<< (ACC_W - 1)) - 1);
  localparam logic signed [NEXT_W-1:0] AccMin = NEXT_W'(-(64'sd1 <<< (ACC_W - 1)));

  function automatic logic [ACC_W:0] step(input logic signed [ACC_W-1:0] acc, input g_t grad,
                                          input logic [3:0] amount);
    logic signed [DELTA_W-1:0] delta;
    logic signed [ NEXT_W-1:0] next;
    delta = (DELTA_W'(grad) <<< 4) >>> amount;
    next  = NEXT_W'(acc) - NEXT_W'(delta);
    if (next > AccMax) begin
      return {1'b1, AccMax[ACC_W-1:0]};
    end
    if (next < AccMin) begin
      return {1'b1, AccMin[ACC_W-1:0]};
    end
    return {1'b0, next[ACC_W-1:0]};
  endfunction

  acc_t [EQ_TAPS-1:0] acc_r;
  acc_t [EQ_TAPS-1:0] acc_step;
  logic [EQ_TAPS-1:0] sat_re;
  logic [EQ_TAPS-1:0] sat_im;

  always_comb begin
    for (int k = 0; k < EQ_TAPS; k++) begin
      {sat_re[k], acc_step[k].re} = step(acc_r[k].re, grad_re_r[k], shift);
      {sat_im[k], acc_step[k].im} = step(acc_r[k].im, grad_im_r[k], shift);
    end
  end

  logic                 write;
  logic [SAT_CNT_W-1:0] sat_nxt;

  assign write = i_filtered && i_write_ok;

  always_comb begin
    sat_nxt = '0;
    for (int k = 0; k < EQ_TAPS; k++) begin
      sat_nxt = sat_nxt + SAT_CNT_W'(sat_re[k]) + SAT_CNT_W'(sat_im[k]);
    end
  end

  logic [SAT_CNT_W-1:0] sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        acc_r[k].re <= k == CENTRE_TAP ? CENTRE_ACC : 32'sd0;
        acc_r[k].im <= '0;
      end
    end else if (write) begin
      acc_r <= acc_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= '0;
    end else begin
      sat_r <= write && !i_load ? sat_nxt : '0;
    end
  end

  // filter taps, the top half of each accumulator
  always_comb begin
    for (int k = 0; k < EQ_TAPS; k++) begin
      o_taps[k].re = $signed(acc_r[k].re[ACC_W-1-:TAP_W]);
      o_taps[k].im = $signed(acc_r[k].im[ACC_W-1-:TAP_W]);
    end
  end

  // tap readback, rounded one clock after the accumulators and selected by the port
  function automatic logic signed [TAP_W-1:0] round_tap(input logic signed [ACC_W-1:0] acc);
    logic signed [ACC_W:0] rounded;
    rounded = ((ACC_W + 1)'(acc) + (ACC_W + 1)'(1 << 15)) >>> 16;
    if (rounded > (ACC_W + 1)'(32767)) begin
      return 16'sd32767;
    end
    return $signed(rounded[TAP_W-1:0]);
  endfunction

  taps_t rounded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        rounded_r[k].re <= round_tap(k == CENTRE_TAP ? CENTRE_ACC : 32'sd0);
        rounded_r[k].im <= '0;
      end
    end else begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        rounded_r[k].re <= round_tap(acc_r[k].re);
        rounded_r[k].im <= round_tap(acc_r[k].im);
      end
    end
  end

  assign o_tap = rounded_r[i_tap_sel];
  assign o_sat = sat_r;

`ifndef SYNTHESIS
  // words filtered whose error is not yet stored, at most the depth of the store
  int in_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(i_filtered) - int'(i_valid);
    end
  end

  a_store_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight >= 0 && in_flight <= ERR_SLOTS);
  a_load_centres :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |=> acc_r[CENTRE_TAP].re == CENTRE_ACC && acc_r[CENTRE_TAP].im == '0);
  a_held_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write && !i_load |=> $stable(acc_r));
  a_write_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> i_filtered);
  a_sat_only_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(write) |-> sat_r == '0);
`endif

endmodule
