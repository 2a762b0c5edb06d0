module rdm_eq_ctrl
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  eq_cfg_t             i_cfg,
    input  logic                i_timing_lock,
    input  logic                i_frame_lock,
    input  logic                i_dropout_active,
    input  logic                i_valid,
    input  logic                i_level_steady,
    input  logic                i_level_mark,
    input  logic                i_loss_mark,
    input  logic    [CNT_W-1:0] i_mer_sig,
    input  logic    [CNT_W-1:0] i_mer_err,
    input  logic                i_mer_done,
    input  logic                i_uw_fail,
    input  logic                i_filtered,
    output logic    [     15:0] o_radius,
    output logic    [      3:0] o_cma_shift,
    output logic    [      3:0] o_dd_shift,
    output logic                o_frozen,
    output logic                o_dd,
    output logic                o_write_ok,
    output logic                o_load,
    output logic                o_restart,
    output logic                o_uw_restart
);

  localparam int SHIFTED_W = CNT_W + 64;
  localparam int FRESH_W = $clog2(DLMS_WORDS);
  localparam logic [FRESH_W-1:0] FRESH_FULL = FRESH_W'(DLMS_WORDS - 1);
  localparam int CMA_WORDS_W = CMA_LIMIT_LOG2 + 1;

  // lock held for the words received before its loss
  // Frame and timing lock fall while the words of the frames received whole before the loss have
  // still to pass. The synchronizer marks the first word received after every such loss, and
  // both locks are held until the word after that word, even when they have returned by then.
  // The marked word can still hold the last symbols of a whole frame, and it is filtered only
  // when the next word arrives, so the restart waits for that word to leave the marked word on
  // the old taps.
  logic held_r;
  logic marked_r;
  logic lock_fall;

  assign lock_fall = i_valid && marked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || lock_fall) begin
      held_r   <= 1'b0;
      marked_r <= 1'b0;
    end else begin
      if (i_frame_lock && i_timing_lock) begin
        held_r <= 1'b1;
      end
      if (i_loss_mark) begin
        marked_r <= 1'b1;
      end
    end
  end

  // registered control inputs
  eq_cfg_t cfg_r;
  logic    timing_r;
  logic    frame_r;
  logic    dropout_r;
  logic    level_r;
  logic    restart_prev_r;
  logic    timing_prev_r;
  logic    frame_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r          <= '0;
      timing_r       <= 1'b0;
      frame_r        <= 1'b0;
      dropout_r      <= 1'b0;
      level_r        <= 1'b0;
      restart_prev_r <= 1'b0;
      timing_prev_r  <= 1'b0;
      frame_prev_r   <= 1'b0;
    end else begin
      cfg_r          <= i_cfg;
      timing_r       <= (i_timing_lock || held_r) && !lock_fall;
      frame_r        <= (i_frame_lock || held_r) && !lock_fall;
      dropout_r      <= i_dropout_active;
      level_r        <= i_level_steady;
      restart_prev_r <= cfg_r.restart;
      timing_prev_r  <= timing_r;
      frame_prev_r   <= frame_r;
    end
  end

  // words received after the last loud word
  // The gains ahead still move for a while after the level flags clear, and the time they take
  // grows with the symbol period, so the settle is counted in words that carry the mark. The
  // flags themselves stop the writes at once, before the first loud words, which are marked a
  // little late, arrive. Reset leaves the count full, because the words received while the
  // gains wind up from reset carry the mark.
  localparam logic [LEVEL_SETTLE_LOG2:0] SETTLE_FULL = {1'b1, LEVEL_SETTLE_LOG2'(0)};

  logic [LEVEL_SETTLE_LOG2:0] settle_r;
  logic                       settled;
  logic                       level_ok;

  assign settled  = settle_r[LEVEL_SETTLE_LOG2];
  assign level_ok = level_r && settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= SETTLE_FULL;
    end else if (i_level_mark) begin
      settle_r <= '0;
    end else if (i_valid && !settled) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  // restart causes
  logic restart_event;
  logic cma_stuck;
  logic restart_req;

  assign restart_event = (cfg_r.restart && !restart_prev_r) || (timing_prev_r && !timing_r)
      || (frame_prev_r && !frame_r) || i_uw_fail;
  assign restart_req = restart_event || cma_stuck;

  // words filtered after the last restart or unsteady level
  // the write made when a word is filtered belongs to the word filtered 21 words earlier, so it
  // is kept only when that word too came after the restart and read the new taps, and was not
  // taken while the gain loops ahead were still moving
  logic [FRESH_W-1:0] fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart_req || !level_ok) begin
      fresh_r <= '0;
    end else if (i_filtered && fresh_r != FRESH_FULL) begin
      fresh_r <= fresh_r + 1'b1;
    end
  end

  // mer threshold for the switch to dd
  logic                 done_r;
  logic [SHIFTED_W-1:0] shifted_r;
  logic [    CNT_W-1:0] sig_r;
  logic                 pass_r;
  logic                 miss_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      pass_r <= 1'b0;
      miss_r <= 1'b0;
    end else begin
      done_r <= i_mer_done && frame_r;
      pass_r <= done_r && shifted_r <= SHIFTED_W'(sig_r);
      miss_r <= done_r && shifted_r > SHIFTED_W'(sig_r);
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

  // words adapted in cma without the switch to dd
  // CMA can settle on a wrong solution whose MER never reaches the switch, and the unique-word
  // check only runs in DD. After 2^CMA_LIMIT_LOG2 words adapted in EQ_AUTO without the switch,
  // the next window below the threshold restarts the unit from the start taps.
  logic [CMA_WORDS_W-1:0] cma_words_r;
  logic                   cma_long;

  assign cma_long  = cma_words_r[CMA_WORDS_W-1];
  assign cma_stuck = cma_long && miss_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart_req || cfg_r.mode != EQ_AUTO || dd_flag_r) begin
      cma_words_r <= '0;
    end else if (i_filtered && o_write_ok && !cma_long) begin
      cma_words_r <= cma_words_r + 1'b1;
    end
  end

  // the tap select reaches the readback from the port
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_tap_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_tap_sel = ^cfg_r.tap_sel;

  assign o_radius = cfg_r.cma_radius;
  assign o_cma_shift = cfg_r.cma_shift;
  assign o_dd_shift = cfg_r.dd_shift;
  assign o_frozen = cfg_r.freeze;
  assign o_dd = cfg_r.mode == EQ_DD || (cfg_r.mode == EQ_AUTO && dd_flag_r);
  assign o_write_ok = timing_r && frame_r && !dropout_r && !cfg_r.freeze && cfg_r.mode != EQ_OFF
      && level_ok && fresh_r == FRESH_FULL && !restart_req;
  assign o_load = restart_req || cfg_r.mode == EQ_OFF;
  assign o_restart = restart_req;
  assign o_uw_restart = i_uw_fail;

`ifndef SYNTHESIS
  a_no_write_after_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_req |=> !o_write_ok);
  a_loss_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_fall && frame_r |=> o_load);
  a_held_until_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r && !lock_fall |=> frame_r && timing_r);
  a_mark_before_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loss_mark |-> i_valid && !marked_r);
  a_uw_is_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_uw_fail |-> o_load);
  a_no_write_unsteady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level_ok |-> !o_write_ok);
  a_settle_on_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      settled
  ) |-> $past(
      i_valid && !i_level_mark
  ));
  a_mark_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_level_mark |-> i_valid);
  a_unsteady_drops_gradients :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level_ok |=> fresh_r == '0);
  a_stuck_restarts_auto_cma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cma_stuck |-> cfg_r.mode == EQ_AUTO && !dd_flag_r && o_load);
  a_cma_words_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cma_long |-> cma_words_r[CMA_WORDS_W-2:0] == '0);
`endif

endmodule
