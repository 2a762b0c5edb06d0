module rdm_eq
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
#(
    parameter int WORD_PTS = GW_WORD_PTS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  eq_cfg_t                     i_cfg,
    input  frame_cfg_t  [          1:0] i_frame_cfg,
    input  demap_cfg_t                  i_demap_cfg,
    input  logic                        i_timing_lock,
    input  logic                        i_frame_lock,
    input  logic                        i_level_steady,
    input  logic                        i_level_mark,
    input  logic        [    CNT_W-1:0] i_mer_sig,
    input  logic        [    CNT_W-1:0] i_mer_err,
    input  logic                        i_mer_done,
    input  dropout_t                    i_dropout,
    input  logic                        i_loss_mark,
    input  logic signed [         15:0] i_track_phase,
    input  logic                        i_valid,
    input  sym_t        [ WORD_PTS-1:0] i_pts,
    input  sym_tag_t    [WORD_SYMS-1:0] i_tags,
    input  logic        [  BEATS_W-1:0] i_beats,
    output logic                        o_valid,
    output sym_t        [WORD_SYMS-1:0] o_syms,
    output sym_tag_t    [WORD_SYMS-1:0] o_tags,
    output logic        [  BEATS_W-1:0] o_beats,
    output eq_stat_t                    o_stat,
    output eq_evt_t                     o_evt
);

  localparam int FILTER_SAT_W = $clog2(2 * WORD_SYMS + 1);
  localparam int ERROR_SAT_W = $clog2(4 * WORD_SYMS + 1);
  localparam int TAP_SAT_W = $clog2(2 * EQ_TAPS + 1);
  localparam int TAG_STAGES = EQ_LAT - 1;

  if (WORD_PTS != 2 * WORD_SYMS) begin : g_width_check
    $error("rdm_eq: a word must hold two points per symbol");
  end

  // point history, one word before and one after the filtered word
  sym_t     [ WORD_PTS-1:0] next_r;
  sym_t     [ WORD_PTS-1:0] this_r;
  sym_t     [ WORD_PTS-1:0] last_r;
  sym_tag_t [WORD_SYMS-1:0] held_tags_r;
  logic     [  BEATS_W-1:0] held_beats_r;
  logic                     have_word_r;
  logic                     filter_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r         <= '0;
      this_r         <= '0;
      last_r         <= '0;
      have_word_r    <= 1'b0;
      filter_valid_r <= 1'b0;
    end else begin
      filter_valid_r <= i_valid && have_word_r;
      if (i_valid) begin
        next_r      <= i_pts;
        this_r      <= next_r;
        last_r      <= this_r;
        have_word_r <= 1'b1;
      end
    end
  end

  // tags and beats of the word in next_r wait for the word after it
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      held_tags_r  <= i_tags;
      held_beats_r <= i_beats;
    end
  end

  window_t window;

  always_comb begin
    for (int i = 0; i < WIN_PTS; i++) begin
      if (WIN_BASE + i < WORD_PTS) begin
        window[i] = last_r[WIN_BASE+i];
      end else if (WIN_BASE + i < 2 * WORD_PTS) begin
        window[i] = this_r[WIN_BASE+i-WORD_PTS];
      end else begin
        window[i] = next_r[WIN_BASE+i-2*WORD_PTS];
      end
    end
  end

  // tag delay to the output
  sym_tag_t [WORD_SYMS-1:0] tags_r      [TAG_STAGES];
  logic     [  BEATS_W-1:0] beats_r     [TAG_STAGES];
  sym_tag_t [WORD_SYMS-1:0] tags_now_r;
  logic     [  BEATS_W-1:0] beats_now_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tags_now_r  <= held_tags_r;
      beats_now_r <= held_beats_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tags_r[0]  <= tags_now_r;
    beats_r[0] <= beats_now_r;
    for (int i = 1; i < TAG_STAGES; i++) begin
      tags_r[i]  <= tags_r[i-1];
      beats_r[i] <= beats_r[i-1];
    end
  end

  // control
  logic [15:0] radius;
  logic [ 3:0] cma_shift;
  logic [ 3:0] dd_shift;
  logic        frozen;
  logic        dd;
  logic        write_ok;
  logic        load;
  logic        restart_evt;
  logic        uw_restart_evt;
  logic        uw_fail;

  // the controller holds lock on the carried loss mark, so the dropout start is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic        unused_dropout_start;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_dropout_start = i_dropout.start;

  rdm_eq_ctrl u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_timing_lock   (i_timing_lock),
      .i_frame_lock    (i_frame_lock),
      .i_dropout_active(i_dropout.active),
      .i_valid         (i_valid),
      .i_level_steady  (i_level_steady),
      .i_level_mark    (i_valid && i_level_mark),
      .i_loss_mark     (i_valid && i_loss_mark),
      .i_mer_sig       (i_mer_sig),
      .i_mer_err       (i_mer_err),
      .i_mer_done      (i_mer_done),
      .i_uw_fail       (uw_fail),
      .i_filtered      (filter_valid_r),
      .o_radius        (radius),
      .o_cma_shift     (cma_shift),
      .o_dd_shift      (dd_shift),
      .o_frozen        (frozen),
      .o_dd            (dd),
      .o_write_ok      (write_ok),
      .o_load          (load),
      .o_restart       (restart_evt),
      .o_uw_restart    (uw_restart_evt)
  );

  // filter
  taps_t                    taps;
  logic                     out_valid;
  sym_t  [   WORD_SYMS-1:0] out_syms;
  logic  [FILTER_SAT_W-1:0] filter_sat;

  rdm_eq_filter u_filter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (filter_valid_r),
      .i_window(window),
      .i_taps  (taps),
      .o_valid (out_valid),
      .o_syms  (out_syms),
      .o_sat   (filter_sat)
  );

  // errors
  sym_t                    phasor;
  logic                    err_valid;
  errs_t                   err;
  logic                    err_dd;
  logic  [ERROR_SAT_W-1:0] error_sat;

  rdm_eq_phasor u_phasor (
      .i_clk   (i_clk),
      .i_phase (i_track_phase),
      .o_phasor(phasor)
  );

  rdm_eq_error u_error (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (out_valid),
      .i_syms     (out_syms),
      .i_tags     (tags_r[TAG_STAGES-1]),
      .i_frame_cfg(i_frame_cfg),
      .i_ring1    (i_demap_cfg.ring1),
      .i_ring2    (i_demap_cfg.ring2),
      .i_phasor   (phasor),
      .i_radius   (radius),
      .i_dd       (dd),
      .o_valid    (err_valid),
      .o_err      (err),
      .o_dd       (err_dd),
      .o_sat      (error_sat)
  );

  // update
  sym_t                 tap_readback;
  logic [TAP_SAT_W-1:0] tap_sat;

  rdm_eq_update u_update (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_filtered (filter_valid_r),
      .i_window   (window),
      .i_valid    (err_valid),
      .i_err      (err),
      .i_dd       (err_dd),
      .i_cma_shift(cma_shift),
      .i_dd_shift (dd_shift),
      .i_write_ok (write_ok),
      .i_load     (load),
      .i_tap_sel  (i_cfg.tap_sel),
      .o_taps     (taps),
      .o_tap      (tap_readback),
      .o_sat      (tap_sat)
  );

  // unique-word check
  rdm_eq_uw u_uw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (out_valid),
      .i_syms     (out_syms),
      .i_tags     (tags_r[TAG_STAGES-1]),
      .i_frame_cfg(i_frame_cfg),
      .i_enable   (write_ok),
      .i_dd       (dd),
      .i_clear    (load),
      .o_fail     (uw_fail)
  );

  // only the ring ratios of the demapper settings matter here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_inputs = ^i_demap_cfg;

  // events and status
  eq_evt_t evt_r;
  logic    dd_r;
  logic    adapting_r;
  logic    frozen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r      <= '0;
      dd_r       <= 1'b0;
      adapting_r <= 1'b0;
      frozen_r   <= 1'b0;
    end else begin
      evt_r.restart    <= restart_evt;
      evt_r.uw_restart <= uw_restart_evt;
      evt_r.acc_sat    <= EVT_W'(filter_sat) + error_sat;
      evt_r.tap_sat    <= tap_sat;
      dd_r             <= dd;
      adapting_r       <= write_ok;
      frozen_r         <= frozen;
    end
  end

  always_comb begin
    o_stat.dd       = dd_r;
    o_stat.adapting = adapting_r;
    o_stat.frozen   = frozen_r;
    o_stat.tap      = tap_readback;
  end

  assign o_valid = out_valid;
  assign o_syms  = out_syms;
  assign o_tags  = tags_r[TAG_STAGES-1];
  assign o_beats = beats_r[TAG_STAGES-1];
  assign o_evt   = evt_r;

`ifndef SYNTHESIS
  a_output_needs_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filter_valid_r |-> have_word_r);
  a_evt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(filter_sat) + int'(error_sat) < (1 << EVT_W));
`endif

endmodule
