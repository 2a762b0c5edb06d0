module rdm_carrier
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
#(
    parameter int WORD_PTS = GW_WORD_PTS,
    parameter bit HAS_EQ   = GW_HAS_EQ,
    parameter bit HAS_APSK = GW_HAS_APSK
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  carrier_cfg_t                  i_cfg,
    input  fll_cfg_t                      i_fll_cfg,
    input  track_cfg_t                    i_track_cfg,
    input  frame_cfg_t    [          1:0] i_frame_cfg,
    input  demap_cfg_t                    i_demap_cfg,
    input  dropout_t                      i_dropout,
    input  logic                          i_rescale,
    input  logic signed   [          3:0] i_rescale_shift,
    input  logic                          i_lock_loss,
    input  logic                          i_loss_mark,
    input  logic                          i_cut_mark,
    input  logic                          i_loud_mark,
    input  logic                          i_valid,
    input  sym_t          [ WORD_PTS-1:0] i_pts,
    input  logic          [   FREQ_W-1:0] i_freq,
    input  logic          [   STEP_W-1:0] i_step,
    input  sym_tag_t      [WORD_SYMS-1:0] i_tags,
    input  logic          [  BEATS_W-1:0] i_beats,
    output logic signed   [   FREQ_W-1:0] o_fll_freq,
    output logic                          o_ff_valid,
    output sym_t          [ WORD_PTS-1:0] o_ff_pts,
    output sym_tag_t      [WORD_SYMS-1:0] o_ff_tags,
    output logic          [  BEATS_W-1:0] o_ff_beats,
    output logic                          o_ff_loss_mark,
    output logic                          o_ff_level_mark,
    input  logic                          i_eq_valid,
    input  sym_t          [WORD_SYMS-1:0] i_eq_syms,
    input  sym_tag_t      [WORD_SYMS-1:0] i_eq_tags,
    input  logic          [  BEATS_W-1:0] i_eq_beats,
    output logic signed   [         15:0] o_track_phase,
    output logic                          o_valid,
    output sym_t          [WORD_SYMS-1:0] o_syms,
    output sym_tag_t      [WORD_SYMS-1:0] o_tags,
    output logic          [  BEATS_W-1:0] o_beats,
    output carrier_stat_t                 o_stat,
    output fll_stat_t                     o_fll_stat,
    output fll_evt_t                      o_fll_evt,
    output track_stat_t                   o_track_stat,
    output track_evt_t                    o_track_evt,
    output carrier_evt_t                  o_evt
);

  localparam int PTS_PER_SYM = WORD_PTS / WORD_SYMS;
  localparam int FRAME_IDS = 1 << FRAME_ID_W;
  localparam int LOSSES = 4;
  localparam int LOSS_COUNT_W = $clog2(LOSSES + 1);
  localparam int LOSS_IDX_W = $clog2(LOSSES);
  // more sequence numbers than words the section can hold
  localparam int LOSS_SEQ_W = $clog2(2 * DELAY_WORDS);

  // feedforward section
  logic                                  interp_en;
  logic                                  known_valid;
  logic        [ WORD_SYMS-1:0][Z_W-1:0] known_re;
  logic        [ WORD_SYMS-1:0][Z_W-1:0] known_im;
  logic        [ WORD_SYMS-1:0]          known;
  logic                                  sof_any;
  logic                                  sof_in_step;
  logic        [WORD_IDX_W-1:0]          sof_at;
  logic                                  adv_valid;
  logic signed [   SLOPE_W-1:0]          adv_slope;
  logic signed [ PHASE16_W-1:0]          adv_step;
  logic                                  adv_near;
  logic                                  ff_slip;
  sym_tag_t    [ WORD_SYMS-1:0]          ff_tags;
  logic                                  confirmed;
  logic                                  recheck;
  logic                                  recheck_pass;
  logic                                  recheck_fail;
  logic        [FRAME_ID_W-1:0]          last_id_r;
  logic        [FRAME_ID_W-1:0]          last_id_nxt;

  rdm_carrier_ff #(
      .WORD_PTS(WORD_PTS)
  ) u_ff (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_frame_cfg  (i_frame_cfg),
      .i_valid      (i_valid),
      .i_pts        (i_pts),
      .i_freq       (i_freq),
      .i_step       (i_step),
      .i_tags       (i_tags),
      .i_beats      (i_beats),
      .i_interp_en  (interp_en),
      .i_slip_en    (i_track_cfg.enable),
      .i_slip_limit (i_track_cfg.slip_limit),
      .o_valid      (o_ff_valid),
      .o_pts        (o_ff_pts),
      .o_tags       (ff_tags),
      .o_beats      (o_ff_beats),
      .o_stat       (o_stat),
      .o_evt        (o_evt),
      .o_known_valid(known_valid),
      .o_known_re   (known_re),
      .o_known_im   (known_im),
      .o_known      (known),
      .o_sof_any    (sof_any),
      .o_sof_in_step(sof_in_step),
      .o_sof_at     (sof_at),
      .o_adv_valid  (adv_valid),
      .o_adv_slope  (adv_slope),
      .o_adv_step   (adv_step),
      .o_adv_near   (adv_near),
      .o_slip       (ff_slip)
  );

  // dropout as the loop sees it
  // The words received before a dropout are still in the synchronizer's output delay at the
  // cut and reach the loop during the flush. The loop estimates over them as over any other
  // words, so that a unique word received whole can still settle a pending recheck, and it
  // holds from the word that carries the dropout's loss of lock until the input returns.
  dropout_t fll_dropout;
  logic     fll_cut_r;
  logic     fll_gap_r;

  assign fll_dropout.start  = i_valid && i_cut_mark && fll_cut_r;
  assign fll_dropout.active = fll_dropout.start || (fll_gap_r && i_dropout.active);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fll_cut_r <= 1'b0;
      fll_gap_r <= 1'b0;
    end else begin
      if (i_dropout.start) begin
        fll_cut_r <= 1'b1;
      end else if (fll_dropout.start) begin
        fll_cut_r <= 1'b0;
      end
      if (fll_dropout.start) begin
        fll_gap_r <= 1'b1;
      end else if (!i_dropout.active) begin
        fll_gap_r <= 1'b0;
      end
    end
  end

  // frequency-locked loop
  rdm_carrier_fll u_fll (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_fll_cfg),
      .i_dropout      (fll_dropout),
      .i_rescale      (i_rescale),
      .i_rescale_shift(i_rescale_shift),
      .i_lock_loss    (i_lock_loss),
      .i_word_valid   (i_valid),
      .i_word_freq    (i_freq),
      .i_known_valid  (known_valid),
      .i_known_re     (known_re),
      .i_known_im     (known_im),
      .i_known        (known),
      .i_sof_any      (sof_any),
      .i_sof_in_step  (sof_in_step),
      .i_sof_at       (sof_at),
      .i_adv_valid    (adv_valid),
      .i_adv_slope    (adv_slope),
      .i_adv_step     (adv_step),
      .i_adv_near     (adv_near),
      .o_freq         (o_fll_freq),
      .o_interp_en    (interp_en),
      .o_confirmed    (confirmed),
      .o_recheck      (recheck),
      .o_recheck_pass (recheck_pass),
      .o_recheck_fail (recheck_fail),
      .o_stat         (o_fll_stat),
      .o_evt          (o_fll_evt)
  );

  // frames started before the loop confirmed its frequency, closed as aborted
  // Their data follow a line extrapolated in the pull-in stage, which no reference can check,
  // so they are marked at their start and the mark is put on their eof as it leaves. Frames
  // started while the loop rechecks its frequency after a loss of lock hold a provisional mark,
  // which the recheck either drops or makes final.
  logic [FRAME_IDS-1:0] unconfirmed_r;
  logic [FRAME_IDS-1:0] unconfirmed_nxt;
  logic [FRAME_IDS-1:0] provisional_r;
  logic [FRAME_IDS-1:0] provisional_nxt;
  logic [FRAME_IDS-1:0] loud_r;
  logic [FRAME_IDS-1:0] loud_nxt;

  always_comb begin
    unconfirmed_nxt = unconfirmed_r;
    provisional_nxt = provisional_r;
    loud_nxt        = loud_r;
    o_ff_tags       = ff_tags;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (o_ff_valid && ff_tags[s].eof) begin
        o_ff_tags[s].aborted = ff_tags[s].aborted || unconfirmed_r[ff_tags[s].frame_id]
            || provisional_r[ff_tags[s].frame_id] || loud_r[ff_tags[s].frame_id];
        unconfirmed_nxt[ff_tags[s].frame_id] = 1'b0;
        provisional_nxt[ff_tags[s].frame_id] = 1'b0;
        loud_nxt[ff_tags[s].frame_id] = 1'b0;
      end
    end
    last_id_nxt = last_id_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (i_valid && i_tags[s].sof) begin
        unconfirmed_nxt[i_tags[s].frame_id] = i_fll_cfg.enable && !confirmed;
        provisional_nxt[i_tags[s].frame_id] = i_fll_cfg.enable && confirmed && recheck;
        loud_nxt[i_tags[s].frame_id] = 1'b0;
        last_id_nxt = i_tags[s].frame_id;
      end
    end

    // frames with a symbol received while the input level was loud
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (i_valid && i_loud_mark && i_tags[s].field != FLD_NONE) begin
        loud_nxt[i_tags[s].frame_id] = 1'b1;
      end
    end

    // A clear reaches the derotator with the start of its target frame, so the rest of that
    // frame is derotated without the loop frequency. The last frame started is marked too.
    if (i_fll_cfg.enable && i_fll_cfg.clear) begin
      unconfirmed_nxt[last_id_r] = 1'b1;
    end

    // recheck result
    if (recheck_fail) begin
      unconfirmed_nxt = unconfirmed_nxt | provisional_nxt;
    end
    if (recheck_pass || recheck_fail) begin
      provisional_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unconfirmed_r <= '0;
      provisional_r <= '0;
      loud_r        <= '0;
      last_id_r     <= '0;
    end else begin
      unconfirmed_r <= unconfirmed_nxt;
      provisional_r <= provisional_nxt;
      loud_r        <= loud_nxt;
      last_id_r     <= last_id_nxt;
    end
  end

  // losses of lock through the feedforward section
  // The section passes every word once and in order, so a loss marked on an input word is given
  // out with the output word of the same sequence number. A lock period gives a mark when timing
  // lock falls and one when frame lock falls, and periods are an acquisition apart, so four
  // entries hold every mark at the reset lock windows. A timing lock that flickers faster than
  // the section drains can still fill the queue, and a mark that finds it full moves the newest
  // entry to its own word, so the equalizer restarts late rather than never.
  logic [  LOSS_SEQ_W-1:0] in_seq_r;
  logic [  LOSS_SEQ_W-1:0] out_seq_r;
  logic [  LOSS_SEQ_W-1:0] loss_seq_r   [LOSSES];
  logic [LOSS_COUNT_W-1:0] loss_count_r;
  logic                    loss_push;
  logic                    loss_pop;
  logic                    loss_full;
  logic                    loss_grow;

  assign loss_push = i_valid && i_loss_mark;
  assign loss_pop  = o_ff_valid && loss_count_r != '0 && out_seq_r == loss_seq_r[0];
  assign loss_full = loss_count_r == LOSS_COUNT_W'(unsigned'(LOSSES)) && !loss_pop;
  assign loss_grow = loss_push && !loss_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r     <= '0;
      out_seq_r    <= '0;
      loss_count_r <= '0;
    end else begin
      if (i_valid) begin
        in_seq_r <= in_seq_r + 1'b1;
      end
      if (o_ff_valid) begin
        out_seq_r <= out_seq_r + 1'b1;
      end
      loss_count_r <= loss_count_r + LOSS_COUNT_W'(loss_grow) - LOSS_COUNT_W'(loss_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (loss_pop) begin
      for (int i = 0; i < LOSSES - 1; i++) begin
        loss_seq_r[i] <= loss_seq_r[i+1];
      end
    end
    if (loss_push && loss_full) begin
      loss_seq_r[LOSSES-1] <= in_seq_r;
    end else if (loss_push) begin
      loss_seq_r[LOSS_IDX_W'(loss_count_r-LOSS_COUNT_W'(loss_pop))] <= in_seq_r;
    end
  end

  assign o_ff_loss_mark = loss_pop;

  // loud marks through the feedforward section, by sequence number like the losses
  localparam int MARK_W = $clog2(DELAY_WORDS + 1);
  localparam int MARKS = 1 << MARK_W;

  logic [MARKS-1:0] level_mark_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_mark_r <= '0;
    end else if (i_valid) begin
      level_mark_r[in_seq_r[MARK_W-1:0]] <= i_loud_mark;
    end
  end

  assign o_ff_level_mark = o_ff_valid && level_mark_r[out_seq_r[MARK_W-1:0]];

  // tracking section input, from the equalizer or the on-time points
  logic                     track_valid;
  sym_t     [WORD_SYMS-1:0] track_syms;
  sym_tag_t [WORD_SYMS-1:0] track_tags;
  logic     [  BEATS_W-1:0] track_beats;

  if (HAS_EQ) begin : g_eq
    assign track_valid = i_eq_valid;
    assign track_syms  = i_eq_syms;
    assign track_tags  = i_eq_tags;
    assign track_beats = i_eq_beats;
  end else begin : g_no_eq
    // no equalizer in this build, so its return path is not used
    /* verilator lint_off UNUSEDSIGNAL */
    logic                                                         unused_eq_valid;
    logic [WORD_SYMS*($bits(sym_t)+$bits(sym_tag_t))+BEATS_W-1:0] unused_eq;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_eq_valid = i_eq_valid;
    assign unused_eq       = {i_eq_syms, i_eq_tags, i_eq_beats};

    assign track_valid     = o_ff_valid;
    assign track_tags      = o_ff_tags;
    assign track_beats     = o_ff_beats;
    for (genvar s = 0; s < WORD_SYMS; s++) begin : g_ontime
      assign track_syms[s] = o_ff_pts[s*PTS_PER_SYM];
    end
  end

  // tracking section, whose slip event also counts the slips that the references absorbed
  track_evt_t track_evt;

  rdm_carrier_track #(
      .HAS_APSK(HAS_APSK)
  ) u_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_track_cfg),
      .i_frame_cfg(i_frame_cfg),
      .i_demap_cfg(i_demap_cfg),
      .i_dropout  (i_dropout),
      .i_valid    (track_valid),
      .i_syms     (track_syms),
      .i_tags     (track_tags),
      .i_beats    (track_beats),
      .o_valid    (o_valid),
      .o_syms     (o_syms),
      .o_tags     (o_tags),
      .o_beats    (o_beats),
      .o_phase    (o_track_phase),
      .o_stat     (o_track_stat),
      .o_evt      (track_evt)
  );

  always_comb begin
    o_track_evt      = track_evt;
    o_track_evt.slip = track_evt.slip | ff_slip;
  end

`ifndef SYNTHESIS
  // words in the feedforward section
  logic [LOSS_SEQ_W-1:0] in_section;

  assign in_section = in_seq_r - out_seq_r;

  // a frame is marked at its start while the loop has not confirmed, or by a failed recheck
  a_unconfirmed_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (unconfirmed_nxt & ~unconfirmed_r) != '0 |->
      (i_valid && i_fll_cfg.enable && !confirmed) || recheck_fail
      || (i_fll_cfg.enable && i_fll_cfg.clear));

  // a loud mark comes only with a marked input word
  a_loud_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (loud_nxt & ~loud_r) != '0 |-> i_valid && i_loud_mark);

  // provisional marks are made only while a recheck is pending
  a_provisional_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (provisional_nxt & ~provisional_r) != '0 |-> i_valid && recheck && !recheck_pass);

  // the loop's hold starts with a word and lasts no longer than the dropout at the port
  a_fll_dropout_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fll_dropout.start |-> i_valid);
  a_fll_dropout_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fll_dropout.active && !fll_dropout.start |-> i_dropout.active);

  // a loss leaves the section with a word, and the loss queue holds at most its entries
  a_loss_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ff_loss_mark |-> o_ff_valid);
  a_level_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ff_level_mark |-> o_ff_valid);
  a_level_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_section < LOSS_SEQ_W'(unsigned'(MARKS)));
  a_loss_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loss_count_r <= LOSS_COUNT_W'(unsigned'(LOSSES)));

  // the derotator steering moves only while the loop is enabled
  a_fll_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_fll_cfg.enable
  ) |-> o_fll_freq == '0);
`endif

endmodule
