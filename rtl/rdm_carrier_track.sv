module rdm_carrier_track
  import rdm_pkg::*;
  import rdm_carrier_track_pkg::*;
#(
    parameter bit HAS_APSK = 1'b1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  track_cfg_t                  i_cfg,
    input  frame_cfg_t  [          1:0] i_frame_cfg,
    input  demap_cfg_t                  i_demap_cfg,
    input  dropout_t                    i_dropout,
    input  logic                        i_valid,
    input  sym_t        [WORD_SYMS-1:0] i_syms,
    input  sym_tag_t    [WORD_SYMS-1:0] i_tags,
    input  logic        [  BEATS_W-1:0] i_beats,
    output logic                        o_valid,
    output sym_t        [WORD_SYMS-1:0] o_syms,
    output sym_tag_t    [WORD_SYMS-1:0] o_tags,
    output logic        [  BEATS_W-1:0] o_beats,
    output logic signed [         15:0] o_phase,
    output track_stat_t                 o_stat,
    output track_evt_t                  o_evt
);

  localparam int PROD_W = 2 * SYM_W;
  localparam int DET_W = 2 * SYM_W + 1;
  localparam int SUM_W = DET_W + 3;
  localparam int ERR_PROD_W = SUM_W + INV_W;
  localparam int COUNT_W = $clog2(WORD_SYMS + 1);
  localparam int DELAY_WORDS = 32;
  localparam int ROT_STAGES = 3;
  localparam int EPOCH_W = 2;
  localparam int EPOCHS = 1 << EPOCH_W;
  localparam int OUT_STAGES = 3;
  localparam int DET_STAGES = 8;
  localparam logic signed [SUM_W:0] FREQ_MAX = (SUM_W + 1)'((1 << (TRK_FREQ_W - 1)) - 1);
  localparam logic signed [SUM_W:0] FREQ_MIN = -(SUM_W + 1)'((1 << (TRK_FREQ_W - 1)) - 1);
  localparam logic [TURN_W-1:0] EIGHTH_TURN = 16'h2000;

  // loop state
  logic        [   THETA_W-1:0] theta_r;
  logic signed [TRK_FREQ_W-1:0] freq_r;
  logic                         frozen;

  assign frozen = i_cfg.hold | i_dropout.active;

  // output valid and rotation saturation, used by the event logic below
  logic       [OUT_STAGES-1:0] out_valid_r;
  logic                        out_clip;

  // only the ring ratios of the demapper settings matter here
  /* verilator lint_off UNUSEDSIGNAL */
  demap_cfg_t                  unused_demap_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_demap_cfg = i_demap_cfg;

  // stages 1 to 3: derotation by the loop phase, with the word and its phase alongside
  logic     [   TURN_W-1:0] angle_now;
  logic     [   TURN_W-1:0] corr_r        [    EPOCHS];
  logic     [  EPOCH_W-1:0] epoch_r;
  logic     [  EPOCH_W-1:0] epoch_in;
  logic     [  EPOCH_W-1:0] epoch_at_r    [ROT_STAGES];
  logic     [   TURN_W-1:0] tail_corr_at_r[ROT_STAGES];
  logic     [WORD_SYMS-1:0] tail;
  logic     [WORD_SYMS-1:0] tail_at_r     [ROT_STAGES];
  logic     [   TURN_W-1:0] jump_r;
  logic     [   TURN_W-1:0] jump_at_r     [ROT_STAGES];
  sym_t     [WORD_SYMS-1:0] syms_r3;
  logic                     clip_r3;
  sym_t     [WORD_SYMS-1:0] raw_r         [ROT_STAGES];
  sym_tag_t [WORD_SYMS-1:0] tags_r        [ROT_STAGES];
  logic     [  BEATS_W-1:0] beats_r       [ROT_STAGES];
  logic     [   TURN_W-1:0] angle_r       [ROT_STAGES];
  logic     [   TURN_W-1:0] corr_at_r     [ROT_STAGES];
  sym_tag_t [WORD_SYMS-1:0] tags_r3;
  mod_e     [WORD_SYMS-1:0] mods_r3;
  logic     [WORD_SYMS-1:0] usable_r3;

  assign angle_now = theta_r[THETA_W-1-:TURN_W];

  // each frame's words take the unique-word corrections of their own epoch only; the line and the
  // pipeline hold words of at most four frames, because a frame is at least 113 symbols
  always_comb begin
    epoch_in = epoch_r;
    tail     = '0;
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      if (i_tags[s].sof) begin
        epoch_in = epoch_r + 1'b1;
        tail     = '0;
      end else begin
        tail[s] = 1'b1;
      end
    end
    if (epoch_in == epoch_r) tail = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else if (i_valid) begin
      epoch_r <= epoch_in;
    end
  end

  rdm_carrier_track_rot u_loop_rot (
      .i_clk       (i_clk),
      .i_angle     (angle_now),
      .i_angle_tail(angle_now),
      .i_tail      ('0),
      .i_syms      (i_syms),
      .o_syms      (syms_r3),
      .o_clip      (clip_r3)
  );

  always_ff @(posedge i_clk) begin
    raw_r[0]          <= i_syms;
    tags_r[0]         <= i_tags;
    beats_r[0]        <= i_beats;
    angle_r[0]        <= angle_now;
    corr_at_r[0]      <= corr_r[epoch_in];
    epoch_at_r[0]     <= epoch_in;
    jump_at_r[0]      <= jump_r;
    tail_corr_at_r[0] <= corr_r[epoch_r];
    tail_at_r[0]      <= tail;
    for (int k = 1; k < ROT_STAGES; k++) begin
      raw_r[k]          <= raw_r[k-1];
      tags_r[k]         <= tags_r[k-1];
      beats_r[k]        <= beats_r[k-1];
      angle_r[k]        <= angle_r[k-1];
      corr_at_r[k]      <= corr_at_r[k-1];
      epoch_at_r[k]     <= epoch_at_r[k-1];
      jump_at_r[k]      <= jump_at_r[k-1];
      tail_corr_at_r[k] <= tail_corr_at_r[k-1];
      tail_at_r[k]      <= tail_at_r[k-1];
    end
  end

  assign tags_r3 = tags_r[ROT_STAGES-1];

  // only data symbols steer the loop; the known fields would pull an 8PSK loop that has slipped
  // by 45 degrees from both sides of a qpsk decision boundary, and the unique word sets the phase
  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      mods_r3[s]   = i_frame_cfg[tags_r3[s].bank].modulation;
      usable_r3[s] = tags_r3[s].field == FLD_DATA || tags_r3[s].field == FLD_DROP;
    end
  end

  // valid pipeline up to the loop update
  localparam int VALID_STAGES = ROT_STAGES + DET_STAGES - 1;

  logic [VALID_STAGES:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[VALID_STAGES-1:1], i_valid};
    end
  end

  // stages 4 and 5: decisions, with the symbols alongside
  sym_t [WORD_SYMS-1:0] decs;
  sym_t [WORD_SYMS-1:0] syms_r4;
  sym_t [WORD_SYMS-1:0] syms_r5;
  logic [WORD_SYMS-1:0] usable_r4;
  logic [WORD_SYMS-1:0] usable_r5;

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_slicer
    rdm_slicer #(
        .HAS_APSK(HAS_APSK)
    ) u_slicer (
        .i_clk  (i_clk),
        .i_sym  (syms_r3[s]),
        .i_mod  (mods_r3[s]),
        .i_ring1(i_demap_cfg.ring1),
        .i_ring2(i_demap_cfg.ring2),
        .o_dec  (decs[s])
    );
  end

  always_ff @(posedge i_clk) begin
    syms_r4   <= syms_r3;
    syms_r5   <= syms_r4;
    usable_r4 <= usable_r3;
    usable_r5 <= usable_r4;
  end

  // stage 6: cross products of the phase detector
  logic signed [   PROD_W-1:0] cross_a_r [WORD_SYMS];
  logic signed [   PROD_W-1:0] cross_b_r [WORD_SYMS];
  logic        [WORD_SYMS-1:0] usable_r6;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      cross_a_r[s] <= PROD_W'(syms_r5[s].im) * PROD_W'(decs[s].re);
      cross_b_r[s] <= PROD_W'(syms_r5[s].re) * PROD_W'(decs[s].im);
    end
    usable_r6 <= usable_r5;
  end

  // stage 7: im(y conj(d)) of each usable symbol and their count
  logic signed [  DET_W-1:0] det_r7   [WORD_SYMS];
  logic        [COUNT_W-1:0] count;
  logic        [COUNT_W-1:0] count_r7;

  always_comb begin
    count = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      count = count + COUNT_W'(usable_r6[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      det_r7[s] <= '0;
      if (usable_r6[s]) det_r7[s] <= DET_W'(cross_a_r[s]) - DET_W'(cross_b_r[s]);
    end
    count_r7 <= count;
  end

  // stages 8 and 9: word sum
  logic signed [  SUM_W-1:0] pair_r8  [WORD_SYMS/2];
  logic        [COUNT_W-1:0] count_r8;
  logic signed [  SUM_W-1:0] sum_r9;
  logic        [COUNT_W-1:0] count_r9;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < WORD_SYMS / 2; p++) begin
      pair_r8[p] <= SUM_W'(det_r7[2*p]) + SUM_W'(det_r7[2*p+1]);
    end
    count_r8 <= count_r7;
    sum_r9   <= (pair_r8[0] + pair_r8[1]) + (pair_r8[2] + pair_r8[3]);
    count_r9 <= count_r8;
  end

  // stage 10: mean over the usable symbols, about 2^24 per radian at unit energy
  logic signed [ERR_PROD_W-1:0] mean_prod;
  logic signed [     SUM_W-1:0] err_r10;
  logic                         has_err_r10;

  assign mean_prod = ERR_PROD_W'(sum_r9) * ERR_PROD_W'($signed({1'b0, INV_COUNT[count_r9]}));

  always_ff @(posedge i_clk) begin
    err_r10     <= SUM_W'(mean_prod >>> 16);
    has_err_r10 <= count_r9 != '0;
  end

  // unique word phase, measured on the derotated symbols
  logic                       uw_valid;
  logic signed [UW_SUM_W-1:0] uw_re;
  logic signed [UW_SUM_W-1:0] uw_im;
  logic                       angle_valid;
  logic        [  TURN_W-1:0] angle;

  rdm_carrier_track_uw u_uw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_frame_cfg(i_frame_cfg),
      .i_valid    (valid_r[ROT_STAGES]),
      .i_syms     (syms_r3),
      .i_tags     (tags_r3),
      .o_valid    (uw_valid),
      .o_re       (uw_re),
      .o_im       (uw_im)
  );

  rdm_carrier_track_atan u_atan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(uw_valid),
      .i_x    (uw_re),
      .i_y    (uw_im),
      .o_valid(angle_valid),
      .o_angle(angle)
  );

  // frame before each unique word, so that a slip can abort it
  logic [FRAME_ID_W-1:0] last_eof_id_r;
  logic                  prev_word_eof_r;
  logic [FRAME_ID_W-1:0] prev_id_r;
  logic                  prev_ok_r;
  logic                  word_eof;
  logic                  word_sof;
  logic [FRAME_ID_W-1:0] word_eof_id;

  always_comb begin
    word_eof    = 1'b0;
    word_sof    = 1'b0;
    word_eof_id = last_eof_id_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (tags_r3[s].eof) begin
        word_eof    = 1'b1;
        word_eof_id = tags_r3[s].frame_id;
      end
      word_sof = word_sof | tags_r3[s].sof;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_word_eof_r <= 1'b0;
      last_eof_id_r   <= '0;
      prev_ok_r       <= 1'b0;
      prev_id_r       <= '0;
    end else if (valid_r[ROT_STAGES]) begin
      // only an eof in the word before the start, or in the same word, can still be aborted;
      // after a cut or a search the frame before has left the line
      prev_word_eof_r <= word_eof;
      if (word_eof) last_eof_id_r <= word_eof_id;
      if (word_sof) begin
        prev_ok_r <= word_eof | prev_word_eof_r;
        prev_id_r <= word_eof_id;
      end
    end
  end

  // decision on the unique word: replace the phase, count a slip
  logic signed [    TURN_W-1:0] uw_delta;
  logic        [      TURN_W:0] uw_size;
  logic                         anchored_r;
  logic                         apply_r;
  logic signed [    TURN_W-1:0] apply_delta_r;
  logic        [   EPOCH_W-1:0] apply_epoch_r;
  logic        [   EPOCH_W-1:0] uw_epoch_r;
  logic        [FRAME_ID_W-1:0] uw_prev_id_r;
  logic                         uw_prev_ok_r;
  logic                         slip_r;
  logic                         abort_pending_r;
  logic        [FRAME_ID_W-1:0] abort_id_r;
  logic signed [    TURN_W-1:0] uw_error_r;
  logic                         abort_done;
  logic                         may_apply;

  // a unique word measured before an earlier correction took effect sees that correction too,
  // so the corrections applied since its last word are taken off
  logic        [    TURN_W-1:0] jump_uw_r;
  logic        [    TURN_W-1:0] jump_meas_r;
  logic                         word_uw;

  always_comb begin
    word_uw = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      word_uw = word_uw | (tags_r3[s].field == FLD_UW);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[ROT_STAGES] && word_uw) jump_uw_r <= jump_at_r[ROT_STAGES-1];
    if (uw_valid) jump_meas_r <= jump_uw_r;
  end

  assign uw_delta = $signed(angle - EIGHTH_TURN - (jump_r - jump_meas_r));
  assign uw_size = $unsigned(
      uw_delta[TURN_W-1] ? -(TURN_W + 1)'(uw_delta) : (TURN_W + 1)'(uw_delta)
  );
  assign may_apply = i_cfg.enable & ~frozen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchored_r      <= 1'b0;
      apply_r         <= 1'b0;
      apply_delta_r   <= '0;
      apply_epoch_r   <= '0;
      uw_epoch_r      <= '0;
      uw_prev_id_r    <= '0;
      uw_prev_ok_r    <= 1'b0;
      slip_r          <= 1'b0;
      abort_pending_r <= 1'b0;
      abort_id_r      <= '0;
      uw_error_r      <= '0;
    end else begin
      apply_r <= angle_valid & may_apply;
      slip_r  <= 1'b0;
      if (uw_valid) begin
        uw_epoch_r   <= epoch_r;
        uw_prev_id_r <= prev_id_r;
        uw_prev_ok_r <= prev_ok_r;
      end
      if (angle_valid) begin
        apply_delta_r <= uw_delta;
        apply_epoch_r <= uw_epoch_r;
        uw_error_r    <= uw_delta;
      end
      if (abort_done) abort_pending_r <= 1'b0;
      if (angle_valid && may_apply) begin
        anchored_r <= 1'b1;
        if (anchored_r && uw_size > {1'b0, i_cfg.slip_limit}) begin
          slip_r <= 1'b1;
          if (uw_prev_ok_r) begin
            abort_pending_r <= 1'b1;
            abort_id_r      <= uw_prev_id_r;
          end
        end
      end
      if (!i_cfg.enable || i_dropout.start) anchored_r <= 1'b0;
    end
  end

  // stage 11: loop filter, the unique-word difference moves into the phase
  logic signed [       SUM_W:0] freq_sum;
  logic signed [TRK_FREQ_W-1:0] freq_next;
  logic                         freq_clip;
  logic        [   THETA_W-1:0] theta_next;
  logic                         word_step;

  // the decision-directed path waits for the first unique word, which sets the phase
  assign word_step = valid_r[VALID_STAGES] & may_apply & anchored_r;

  always_comb begin
    freq_sum  = (SUM_W + 1)'(freq_r) + (SUM_W + 1)'(err_r10 >>> i_cfg.ki_shift);
    freq_clip = 1'b0;
    freq_next = freq_r;
    if (word_step && has_err_r10) begin
      if (freq_sum > FREQ_MAX) begin
        freq_next = TRK_FREQ_W'(FREQ_MAX);
        freq_clip = 1'b1;
      end else if (freq_sum < FREQ_MIN) begin
        freq_next = TRK_FREQ_W'(FREQ_MIN);
        freq_clip = 1'b1;
      end else begin
        freq_next = TRK_FREQ_W'(freq_sum);
      end
    end
    theta_next = theta_r;
    if (word_step) begin
      theta_next = theta_next + $unsigned(THETA_W'(freq_next));
      if (has_err_r10) theta_next = theta_next + $unsigned(THETA_W'(err_r10 >>> i_cfg.kp_shift));
    end
    if (apply_r) theta_next = theta_next + {apply_delta_r, 16'h0000};
  end

  logic int_sat_r;
  logic clip_r4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_r   <= '0;
      freq_r    <= '0;
      int_sat_r <= 1'b0;
      clip_r4   <= 1'b0;
    end else begin
      clip_r4   <= (valid_r[ROT_STAGES] & clip_r3) | (out_valid_r[OUT_STAGES-1] & out_clip);
      int_sat_r <= freq_clip | clip_r4;
      if (!i_cfg.enable) begin
        theta_r <= '0;
        freq_r  <= '0;
      end else begin
        theta_r <= theta_next;
        freq_r  <= freq_next;
      end
    end
  end

  // unique-word corrections applied so far, in all and per epoch, so that words of the same
  // frame already past the loop get them too
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < EPOCHS; e++) begin
        corr_r[e] <= '0;
      end
      jump_r <= '0;
    end else if (apply_r) begin
      corr_r[apply_epoch_r] <= corr_r[apply_epoch_r] + $unsigned(apply_delta_r);
      jump_r                <= jump_r + $unsigned(apply_delta_r);
    end
  end

  // delay line of input words, long enough that a frame's last word is still here when the next
  // unique word is decided
  typedef struct packed {
    sym_t [WORD_SYMS-1:0]     syms;
    sym_tag_t [WORD_SYMS-1:0] tags;
    logic [BEATS_W-1:0]       beats;
    logic [TURN_W-1:0]        angle;
    logic [TURN_W-1:0]        corr;
    logic [EPOCH_W-1:0]       epoch;
    logic [TURN_W-1:0]        tail_corr;
    logic [WORD_SYMS-1:0]     tail;
  } word_t;

  word_t [DELAY_WORDS-1:0] line_r;
  logic  [DELAY_WORDS-1:0] held_r;
  logic                    shift;
  word_t                   leaving;
  logic  [ FRAME_ID_W-1:0] left_eof_id_r;
  logic                    left_eof_r;

  assign shift = valid_r[ROT_STAGES];

  always_ff @(posedge i_clk) begin
    if (shift) begin
      line_r[0].syms <= raw_r[ROT_STAGES-1];
      line_r[0].tags <= tags_r3;
      line_r[0].beats <= beats_r[ROT_STAGES-1];
      line_r[0].angle <= angle_r[ROT_STAGES-1];
      line_r[0].corr <= corr_at_r[ROT_STAGES-1];
      line_r[0].epoch <= epoch_at_r[ROT_STAGES-1];
      line_r[0].tail_corr <= tail_corr_at_r[ROT_STAGES-1];
      line_r[0].tail <= tail_at_r[ROT_STAGES-1];
      for (int k = 1; k < DELAY_WORDS; k++) begin
        line_r[k] <= line_r[k-1];
      end
    end
  end

  always_comb begin
    leaving    = line_r[DELAY_WORDS-1];
    abort_done = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (shift && held_r[DELAY_WORDS-1] && abort_pending_r && leaving.tags[s].eof
          && leaving.tags[s].frame_id == abort_id_r) begin
        leaving.tags[s].aborted = 1'b1;
        abort_done = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= '0;
      left_eof_r <= 1'b0;
    end else if (shift) begin
      held_r <= {held_r[DELAY_WORDS-2:0], 1'b1};
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (held_r[DELAY_WORDS-1] && leaving.tags[s].eof) begin
          left_eof_r    <= 1'b1;
          left_eof_id_r <= leaving.tags[s].frame_id;
        end
      end
    end
  end

  // output derotation by the word's own phase plus the corrections since
  logic     [OUT_STAGES-1:0] out_abort_r;
  sym_tag_t [ WORD_SYMS-1:0] out_tags_r  [OUT_STAGES];
  logic     [   BEATS_W-1:0] out_beats_r [OUT_STAGES];

  rdm_carrier_track_rot u_out_rot (
      .i_clk       (i_clk),
      .i_angle     (leaving.angle + (corr_r[leaving.epoch] - leaving.corr)),
      .i_angle_tail(leaving.angle + (corr_r[leaving.epoch-1'b1] - leaving.tail_corr)),
      .i_tail      (leaving.tail),
      .i_syms      (leaving.syms),
      .o_syms      (o_syms),
      .o_clip      (out_clip)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      out_abort_r <= '0;
    end else begin
      out_valid_r <= {out_valid_r[OUT_STAGES-2:0], shift & held_r[DELAY_WORDS-1]};
      out_abort_r <= {out_abort_r[OUT_STAGES-2:0], abort_done};
    end
  end

  always_ff @(posedge i_clk) begin
    out_tags_r[0]  <= leaving.tags;
    out_beats_r[0] <= leaving.beats;
    for (int k = 1; k < OUT_STAGES; k++) begin
      out_tags_r[k]  <= out_tags_r[k-1];
      out_beats_r[k] <= out_beats_r[k-1];
    end
  end

  assign o_valid = out_valid_r[OUT_STAGES-1];
  assign o_tags = out_tags_r[OUT_STAGES-1];
  assign o_beats = out_beats_r[OUT_STAGES-1];
  assign o_phase = $signed(angle_now);
  assign o_stat.phase = $signed(angle_now);
  assign o_stat.freq = $signed(freq_r[TRK_FREQ_W-1-:TURN_W]);
  assign o_stat.uw_error = uw_error_r;
  assign o_evt.slip = slip_r;
  assign o_evt.slip_abort = out_abort_r[OUT_STAGES-1];
  assign o_evt.int_sat = int_sat_r;

`ifndef SYNTHESIS
  // the symbols of the frame before a start are always the first ones of a word
  a_tail_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ((tail + 1'b1) & tail) == '0);

  // the frame to abort is still in the line when the slip is found
  a_abort_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    angle_valid && may_apply && anchored_r && uw_prev_ok_r |->
      !(left_eof_r && left_eof_id_r == uw_prev_id_r));

  a_abort_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_done |-> abort_pending_r);

  a_decision_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) uw_valid |-> ##(ATAN_LAT) angle_valid);
`endif

endmodule
