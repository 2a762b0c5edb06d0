module rdm_commit_formal
  import rdm_pkg::*;
#(
    parameter  int LANES        = TM_LANES,
    parameter  int HOLD_VECTORS = 4,
    parameter  int IDLE_BOUND   = 2 * HOLD_VECTORS + 6,
    localparam int COUNT_W      = $clog2(LANES + 1),
    localparam int LEN_W        = 14
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_req,
    input logic                       i_sync_lock,
    input dropout_t                   i_dropout,
    input logic       [   STEP_W-1:0] i_step,
    input logic       [   STEP_W-1:0] i_step_active,
    input decim_cfg_t                 i_decim,
    input decim_cfg_t                 i_decim_active,
    input logic                       i_bank,
    input logic                       i_next_sym_valid,
    input logic       [         31:0] i_next_sym,
    input logic       [    LEN_W-1:0] i_frame_len,
    input logic                       i_arm,
    input logic       [         31:0] i_arm_sym,
    input logic                       i_out_valid,
    input logic       [         31:0] i_out_sym,
    input logic       [WORD_SYMS-1:0] i_out_flush,
    input logic                       i_place_valid,
    input logic       [         31:0] i_strobe_cnt,
    input logic       [  COUNT_W-1:0] i_count,
    input logic                       i_switch_done
);

  commit_apply_t              apply;
  logic                       ictl_switch;
  logic          [STEP_W-1:0] switch_step;
  logic          [      31:0] switch_strobe;
  logic                       decim_flush;
  logic                       rescale;
  logic signed   [       3:0] rescale_shift;
  logic                       ted_hold;
  logic                       sync_cut;
  logic                       arm_hold;
  commit_stat_t               stat;

  rdm_commit #(
      .LANES       (LANES),
      .HOLD_VECTORS(HOLD_VECTORS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req           (i_req),
      .i_sync_lock     (i_sync_lock),
      .i_dropout       (i_dropout),
      .i_step          (i_step),
      .i_step_active   (i_step_active),
      .i_decim         (i_decim),
      .i_decim_active  (i_decim_active),
      .i_bank          (i_bank),
      .i_next_sym_valid(i_next_sym_valid),
      .i_next_sym      (i_next_sym),
      .i_frame_len     (i_frame_len),
      .i_arm           (i_arm),
      .i_arm_sym       (i_arm_sym),
      .i_out_valid     (i_out_valid),
      .i_out_sym       (i_out_sym),
      .i_out_flush     (i_out_flush),
      .i_place_valid   (i_place_valid),
      .i_strobe_cnt    (i_strobe_cnt),
      .i_count         (i_count),
      .i_switch_done   (i_switch_done),
      .o_apply         (apply),
      .o_ictl_switch   (ictl_switch),
      .o_switch_step   (switch_step),
      .o_switch_strobe (switch_strobe),
      .o_decim_flush   (decim_flush),
      .o_rescale       (rescale),
      .o_rescale_shift (rescale_shift),
      .o_ted_hold      (ted_hold),
      .o_sync_cut      (sync_cut),
      .o_arm_hold      (arm_hold),
      .o_stat          (stat)
  );

  // out of lock and without new requests the unit goes idle within IDLE_BOUND clocks, which
  // covers a decimation hold in flight and a second one for the request pending behind it
  logic              busy;
  logic              unlocked_wait;
  logic [       4:0] wait_r;
  logic              start_wait_r;
  logic              switching_r;
  logic [STEP_W-1:0] step_r;
  logic              init_r = 1'b1;

  // ST_FLIGHT of the unit, which the formal front end cannot reach through the hierarchy
  localparam logic [2:0] FLIGHT = 3'd2;

  assign busy = stat.pending || stat.in_flight;
  assign unlocked_wait = busy && !i_sync_lock && !i_req && i_place_valid;

  always_ff @(posedge i_clk) begin
    init_r       <= 1'b0;
    start_wait_r <= i_rst_n && stat.pending && !stat.in_flight;
    switching_r  <= i_rst_n && ictl_switch;
    step_r       <= switch_step;
    if (!i_rst_n || !unlocked_wait) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

`ifdef FORMAL_PROGRESS
  always_comb begin
    if (i_rst_n && !init_r) assert (wait_r < IDLE_BOUND);
  end
`else
  always_comb begin
    if (i_rst_n && !init_r) begin
      // one commit at a time, and done only when nothing is left
      assert (!(stat.done && busy));
      if (start_wait_r) assert (!stat.pending);

      // a group applies at most once per commit
      if (3'(u_dut.state_r) == FLIGHT) assert ((u_dut.fire & ~u_dut.left_r) == '0);

      // the switch is requested only while its commit is placed, and its step holds
      if (ictl_switch) assert (3'(u_dut.state_r) == FLIGHT && u_dut.left_r.ted);
      if (switching_r && ictl_switch) assert (switch_step == step_r);
    end
  end
`endif
`else
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stat.done && busy));

  a_pending_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stat.pending && !stat.in_flight |=> !stat.pending);

  a_switch_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ictl_switch |-> 3'(u_dut.state_r) == FLIGHT && u_dut.left_r.ted);

  a_unlocked_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    unlocked_wait [* IDLE_BOUND-1] |=> !unlocked_wait);
`endif

endmodule
