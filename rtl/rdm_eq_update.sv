module rdm_eq_update
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  window_t                           i_window,
    input  logic                              i_valid,
    input  errs_t                             i_err,
    input  logic                              i_dd,
    input  logic    [                    3:0] i_cma_shift,
    input  logic    [                    3:0] i_dd_shift,
    input  logic                              i_adapt,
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

  typedef logic signed [GP_W-1:0] gp_t;
  typedef logic signed [G_W-1:0] g_t;

  // points of the word, aligned with its error
  window_t window_r[GRAD_DELAY];

  always_ff @(posedge i_clk) begin
    window_r[0] <= i_window;
    for (int i = 1; i < GRAD_DELAY; i++) begin
      window_r[i] <= window_r[i-1];
    end
  end

  // valid and mode of the word in each stage
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] dd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
    dd_r <= {dd_r[STAGES-2:0], i_dd};
  end

  // products of the error and the conjugate point
  gp_t [WORD_SYMS-1:0][EQ_TAPS-1:0] rr_r;
  gp_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ii_r;
  gp_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ir_r;
  gp_t [WORD_SYMS-1:0][EQ_TAPS-1:0] ri_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        rr_r[s][k] <= GP_W'(i_err[s].re) * GP_W'(window_r[GRAD_DELAY-1][15+2*s-k].re);
        ii_r[s][k] <= GP_W'(i_err[s].im) * GP_W'(window_r[GRAD_DELAY-1][15+2*s-k].im);
        ir_r[s][k] <= GP_W'(i_err[s].im) * GP_W'(window_r[GRAD_DELAY-1][15+2*s-k].re);
        ri_r[s][k] <= GP_W'(i_err[s].re) * GP_W'(window_r[GRAD_DELAY-1][15+2*s-k].im);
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

  assign write = valid_r[STAGES-1] && i_adapt;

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

  // tap readback, rounded
  function automatic logic signed [TAP_W-1:0] round_tap(input logic signed [ACC_W-1:0] acc);
    logic signed [ACC_W:0] rounded;
    rounded = ((ACC_W + 1)'(acc) + (ACC_W + 1)'(1 << 15)) >>> 16;
    if (rounded > (ACC_W + 1)'(32767)) begin
      return 16'sd32767;
    end
    return $signed(rounded[TAP_W-1:0]);
  endfunction

  always_ff @(posedge i_clk) begin
    o_tap.re <= round_tap(acc_r[i_tap_sel].re);
    o_tap.im <= round_tap(acc_r[i_tap_sel].im);
  end

  assign o_sat = sat_r;

`ifndef SYNTHESIS
  a_load_centres :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |=> acc_r[CENTRE_TAP].re == CENTRE_ACC && acc_r[CENTRE_TAP].im == '0);
  a_held_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write && !i_load |=> $stable(acc_r));
  a_sat_only_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(write) |-> sat_r == '0);
`endif

endmodule
