module rdm_eq_ctrl
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  eq_cfg_t                    i_cfg,
    input  logic                       i_timing_lock,
    input  logic                       i_frame_lock,
    input  logic                       i_dropout_active,
    input  logic    [       CNT_W-1:0] i_mer_sig,
    input  logic    [       CNT_W-1:0] i_mer_err,
    input  logic                       i_mer_done,
    input  logic                       i_uw_fail,
    output logic    [            15:0] o_radius,
    output logic    [             3:0] o_cma_shift,
    output logic    [             3:0] o_dd_shift,
    output logic    [EQ_TAP_SEL_W-1:0] o_tap_sel,
    output logic                       o_frozen,
    output logic                       o_dd,
    output logic                       o_adapt,
    output logic                       o_load,
    output logic                       o_restart,
    output logic                       o_uw_restart
);

  localparam int SHIFTED_W = CNT_W + 64;
  localparam int HOLD_W = $clog2(WRITE_HOLD + 1);

  // registered control inputs
  eq_cfg_t cfg_r;
  logic    timing_r;
  logic    frame_r;
  logic    dropout_r;
  logic    restart_prev_r;
  logic    timing_prev_r;
  logic    frame_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r          <= '0;
      timing_r       <= 1'b0;
      frame_r        <= 1'b0;
      dropout_r      <= 1'b0;
      restart_prev_r <= 1'b0;
      timing_prev_r  <= 1'b0;
      frame_prev_r   <= 1'b0;
    end else begin
      cfg_r          <= i_cfg;
      timing_r       <= i_timing_lock;
      frame_r        <= i_frame_lock;
      dropout_r      <= i_dropout_active;
      restart_prev_r <= cfg_r.restart;
      timing_prev_r  <= timing_r;
      frame_prev_r   <= frame_r;
    end
  end

  // restart causes
  logic restart_req;

  assign restart_req = (cfg_r.restart && !restart_prev_r) || (timing_prev_r && !timing_r)
      || (frame_prev_r && !frame_r) || i_uw_fail;

  // write block after a restart
  // gradients in flight were formed with the old taps, so writes wait until the
  // last word that read them has passed the accumulators
  logic [HOLD_W-1:0] hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart_req) begin
      hold_r <= HOLD_W'(WRITE_HOLD);
    end else if (hold_r != '0) begin
      hold_r <= hold_r - 1'b1;
    end
  end

  // mer threshold for the switch to dd
  logic                 done_r;
  logic [SHIFTED_W-1:0] shifted_r;
  logic [    CNT_W-1:0] sig_r;
  logic                 pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      pass_r <= 1'b0;
    end else begin
      done_r <= i_mer_done && frame_r;
      pass_r <= done_r && shifted_r <= SHIFTED_W'(sig_r);
    end
    shifted_r <= SHIFTED_W'(i_mer_err) << cfg_r.mer_shift;
    sig_r     <= i_mer_sig;
  end

  logic dd_flag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart_req || cfg_r.mode != EQ_AUTO) begin
      dd_flag_r <= 1'b0;
    end else if (pass_r) begin
      dd_flag_r <= 1'b1;
    end
  end

  assign o_radius = cfg_r.cma_radius;
  assign o_cma_shift = cfg_r.cma_shift;
  assign o_dd_shift = cfg_r.dd_shift;
  assign o_tap_sel = cfg_r.tap_sel;
  assign o_frozen = cfg_r.freeze;
  assign o_dd = cfg_r.mode == EQ_DD || (cfg_r.mode == EQ_AUTO && dd_flag_r);
  assign o_adapt = timing_r && frame_r && !dropout_r && !cfg_r.freeze && cfg_r.mode != EQ_OFF
      && hold_r == '0;
  assign o_load = restart_req || cfg_r.mode == EQ_OFF;
  assign o_restart = restart_req;
  assign o_uw_restart = i_uw_fail;

`ifndef SYNTHESIS
  a_hold_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(hold_r) <= WRITE_HOLD);
  a_uw_is_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_uw_fail |-> o_load);
`endif

endmodule
