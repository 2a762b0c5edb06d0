module rdm_eq_update_tap
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_filtered,
    input  sym_t  [WORD_SYMS-1:0] i_points,
    input  errs_t                 i_err,
    input  logic  [          3:0] i_shift,
    input  logic                  i_write,
    input  logic                  i_load,
    input  acc_t                  i_start,
    output sym_t                  o_tap,
    output sym_t                  o_rounded,
    output logic                  o_sat_re,
    output logic                  o_sat_im
);

  localparam int GP_W = SYM_W + ERR_W;
  localparam int GS_W = GP_W + 1;
  localparam int G_W = GS_W + 3;
  localparam int DELTA_W = G_W + 4;
  localparam int NEXT_W = DELTA_W + 1;

  typedef logic signed [GP_W-1:0] gp_t;
  typedef logic signed [G_W-1:0] g_t;

  // products of the error and the conjugate point
  gp_t [WORD_SYMS-1:0] rr_r;
  gp_t [WORD_SYMS-1:0] ii_r;
  gp_t [WORD_SYMS-1:0] ir_r;
  gp_t [WORD_SYMS-1:0] ri_r;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        rr_r[s] <= GP_W'(i_err[s].re) * GP_W'(i_points[s].re);
        ii_r[s] <= GP_W'(i_err[s].im) * GP_W'(i_points[s].im);
        ir_r[s] <= GP_W'(i_err[s].im) * GP_W'(i_points[s].re);
        ri_r[s] <= GP_W'(i_err[s].re) * GP_W'(i_points[s].im);
      end
    end
  end

  // sums over the symbols
  g_t [WORD_SYMS-1:0] gre_r;
  g_t [WORD_SYMS-1:0] gim_r;
  g_t [          3:0] l1_re_r;
  g_t [          3:0] l1_im_r;
  g_t [          1:0] l2_re_r;
  g_t [          1:0] l2_im_r;
  g_t                 grad_re_r;
  g_t                 grad_im_r;

  always_ff @(posedge i_clk) begin
    if (i_filtered) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        gre_r[s] <= G_W'(rr_r[s]) + G_W'(ii_r[s]);
        gim_r[s] <= G_W'(ir_r[s]) - G_W'(ri_r[s]);
      end
      for (int i = 0; i < 4; i++) begin
        l1_re_r[i] <= gre_r[2*i] + gre_r[2*i+1];
        l1_im_r[i] <= gim_r[2*i] + gim_r[2*i+1];
      end
      for (int i = 0; i < 2; i++) begin
        l2_re_r[i] <= l1_re_r[2*i] + l1_re_r[2*i+1];
        l2_im_r[i] <= l1_im_r[2*i] + l1_im_r[2*i+1];
      end
      grad_re_r <= l2_re_r[0] + l2_re_r[1];
      grad_im_r <= l2_im_r[0] + l2_im_r[1];
    end
  end

  // step and accumulate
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

  acc_t acc_r;
  acc_t acc_step;
  logic sat_re;
  logic sat_im;

  assign {sat_re, acc_step.re} = step(acc_r.re, grad_re_r, i_shift);
  assign {sat_im, acc_step.im} = step(acc_r.im, grad_im_r, i_shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      acc_r <= i_start;
    end else if (i_write) begin
      acc_r <= acc_step;
    end
  end

  logic sat_re_r;
  logic sat_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_re_r <= 1'b0;
      sat_im_r <= 1'b0;
    end else begin
      sat_re_r <= i_write && !i_load && sat_re;
      sat_im_r <= i_write && !i_load && sat_im;
    end
  end

  // filter tap, the top half of the accumulator
  assign o_tap.re = $signed(acc_r.re[ACC_W-1-:TAP_W]);
  assign o_tap.im = $signed(acc_r.im[ACC_W-1-:TAP_W]);

  // tap readback, rounded one clock after the accumulator
  function automatic logic signed [TAP_W-1:0] round_tap(input logic signed [ACC_W-1:0] acc);
    logic signed [ACC_W:0] rounded;
    rounded = ((ACC_W + 1)'(acc) + (ACC_W + 1)'(1 << 15)) >>> 16;
    if (rounded > (ACC_W + 1)'(32767)) begin
      return 16'sd32767;
    end
    return $signed(rounded[TAP_W-1:0]);
  endfunction

  acc_t round_in;
  sym_t rounded_r;

  assign round_in = !i_rst_n ? i_start : acc_r;

  always_ff @(posedge i_clk) begin
    rounded_r.re <= round_tap(round_in.re);
    rounded_r.im <= round_tap(round_in.im);
  end

  assign o_rounded = rounded_r;
  assign o_sat_re  = sat_re_r;
  assign o_sat_im  = sat_im_r;

`ifndef SYNTHESIS
  a_load_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> acc_r == $past(i_start));
  a_held_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_write && !i_load |=> $stable(acc_r));
  a_write_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> i_filtered);
  a_sat_only_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_write
  ) |-> !sat_re_r && !sat_im_r);
`endif

endmodule
