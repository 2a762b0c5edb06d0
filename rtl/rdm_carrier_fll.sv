module rdm_carrier_fll
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  fll_cfg_t                              i_cfg,
    input  dropout_t                              i_dropout,
    input  logic                                  i_rescale,
    input  logic signed [           3:0]          i_rescale_shift,
    input  logic                                  i_lock_loss,
    input  logic                                  i_word_valid,
    input  logic        [    FREQ_W-1:0]          i_word_freq,
    input  logic                                  i_known_valid,
    input  logic        [ WORD_SYMS-1:0][Z_W-1:0] i_known_re,
    input  logic        [ WORD_SYMS-1:0][Z_W-1:0] i_known_im,
    input  logic        [ WORD_SYMS-1:0]          i_known,
    input  logic                                  i_sof_any,
    input  logic                                  i_sof_in_step,
    input  logic        [WORD_IDX_W-1:0]          i_sof_at,
    input  logic                                  i_adv_valid,
    input  logic signed [   SLOPE_W-1:0]          i_adv_slope,
    input  logic signed [ PHASE16_W-1:0]          i_adv_step,
    input  logic                                  i_adv_near,
    output logic signed [    FREQ_W-1:0]          o_freq,
    output logic                                  o_interp_en,
    output logic                                  o_confirmed,
    output logic                                  o_recheck,
    output logic                                  o_recheck_pass,
    output logic                                  o_recheck_fail,
    output fll_stat_t                             o_stat,
    output fll_evt_t                              o_evt
);

  localparam int RES_W = 16;
  localparam int PULL_W = FLL_EST_W + FLL_PULL_SCALE + 1;
  localparam int TRACK_W = SLOPE_W + FLL_TRACK_SCALE + 1;
  localparam int LIMIT_W = FLL_EST_W + 1;
  localparam int TRACK_RES_W = SLOPE_W - FLL_TRACK_RES_SHIFT;
  localparam int AGREE_W = (TRACK_RES_W > LIMIT_W ? TRACK_RES_W : LIMIT_W) + 1;
  localparam int SCALE_W = FREQ_W + 8;
  localparam int COUNT_W = 2;
  localparam int LEAVE_COUNT_W = $clog2(FLL_LEAVE_RUNS);
  localparam int LEAVE_SUM_W = LIMIT_W + LEAVE_COUNT_W;
  localparam int SETTLE_W = $clog2(FLL_SETTLE_WORDS + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_DONE = SETTLE_W'(FLL_SETTLE_WORDS);
  localparam int STEADY_W = $clog2(FLL_BASE_CLOCKS + 1);
  localparam logic [STEADY_W-1:0] STEADY_DONE = STEADY_W'(FLL_BASE_CLOCKS);
  // clocks after an update in which an estimate can still come from a run closed before it
  localparam int BLANK_W = 5;
  localparam logic signed [FREQ_W-1:0] FREQ_MAX = signed'({1'b0, {(FREQ_W - 1) {1'b1}}});
  localparam logic signed [FREQ_W-1:0] FREQ_MIN = signed'({1'b1, {(FREQ_W - 1) {1'b0}}});
  localparam logic signed [RES_W-1:0] RES_MAX = signed'({1'b0, {(RES_W - 1) {1'b1}}});
  localparam logic signed [RES_W-1:0] RES_MIN = signed'({1'b1, {(RES_W - 1) {1'b0}}});
  localparam logic [COUNT_W-1:0] PULL_RUNS = COUNT_W'(FLL_PULL_RUNS);
  localparam logic [LEAVE_COUNT_W-1:0] LEAVE_LAST = LEAVE_COUNT_W'(FLL_LEAVE_RUNS - 1);

  typedef enum logic {
    STAGE_PULL  = 1'b0,
    STAGE_TRACK = 1'b1
  } stage_e;

  // pull-in estimator
  logic                        settled;
  logic                        pull_update;
  logic                        est_use;
  logic                        est_valid;
  logic signed [FLL_EST_W-1:0] est;
  logic                        est_void;
  logic                        est_sat;

  rdm_carrier_fll_est u_est (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_dropout.start || i_dropout.active || pull_update),
      .i_settled    (settled),
      .i_valid      (i_known_valid),
      .i_z_re       (i_known_re),
      .i_z_im       (i_known_im),
      .i_known      (i_known),
      .i_sof_any    (i_sof_any),
      .i_sof_in_step(i_sof_in_step),
      .i_sof_at     (i_sof_at),
      .o_valid      (est_valid),
      .o_est        (est),
      .o_void       (est_void),
      .o_sat        (est_sat)
  );

  // steps and residuals
  logic signed [   PULL_W-1:0] pull_wide;
  logic                        est_far;
  logic signed [  TRACK_W-1:0] pull_step_wide;
  logic signed [  TRACK_W-1:0] track_wide;
  logic signed [  TRACK_W-1:0] near_wide;
  logic signed [  TRACK_W-1:0] far_wide;
  logic signed [  TRACK_W-1:0] track_res_wide;
  logic signed [  TRACK_W-1:0] fine_wide;
  logic signed [  LIMIT_W-1:0] limit;
  logic signed [  LIMIT_W-1:0] limit2;
  logic signed [  LIMIT_W-1:0] limit4;
  logic signed [  LIMIT_W-1:0] clip;

  // previous pull-in estimate of the pull-in stage
  logic                        prev_valid_r;
  logic signed [FLL_EST_W-1:0] arm_est_r;

  // The gain per update falls with the distance below the knee, so that pilots every 32 symbols
  // keep the loop stable against its delay of more than 800 symbols.
  assign near_wide = (TRACK_W'(i_adv_step) <<< FLL_NEAR_SCALE) >>> i_cfg.track_shift;
  assign far_wide = (TRACK_W'(i_adv_slope) <<< FLL_TRACK_SCALE) >>> i_cfg.track_shift;

  assign pull_wide = (PULL_W'(est) <<< FLL_PULL_SCALE) >>> i_cfg.pull_shift;
  assign track_wide = i_adv_near ? near_wide : far_wide;
  assign track_res_wide = TRACK_W'(i_adv_slope >>> FLL_TRACK_RES_SHIFT);
  assign limit = signed'(LIMIT_W'({1'b0, i_cfg.interp_limit}));
  assign limit2 = signed'(LIMIT_W'({1'b0, i_cfg.interp_limit, 1'b0}));
  assign limit4 = signed'(LIMIT_W'({1'b0, i_cfg.interp_limit, 2'b0}));

  // pull-in step of a tracking estimate at the full resolution of the slope
  assign fine_wide = (TRACK_W'(i_adv_slope) <<< FLL_FINE_SCALE) >>> i_cfg.pull_shift;

  // An estimate of at least four times the limit takes 3/2 of the step, so that the gains of
  // 0.6 to 0.8 that one pull_shift gives over 2.4 to 3.2 samples per symbol still take a residual
  // of 1% of the symbol rate into the range of the fine updates in two frames. An estimate of the
  // other sign than the previous pull-in estimate shows an overshoot and takes the plain step,
  // so gains above 1 do not oscillate.
  assign est_far = (LIMIT_W'(est) >= limit4 || LIMIT_W'(est) <= -limit4)
                && !(prev_valid_r && est[FLL_EST_W-1] != arm_est_r[FLL_EST_W-1]);
  assign pull_step_wide = est_far ? TRACK_W'(pull_wide) + (TRACK_W'(pull_wide) >>> 1)
                        : TRACK_W'(pull_wide);

  // each estimate enters the leave rule clipped to four times the limit
  always_comb begin
    if (LIMIT_W'(est) > limit4) begin
      clip = limit4;
    end else if (LIMIT_W'(est) < -limit4) begin
      clip = -limit4;
    end else begin
      clip = LIMIT_W'(est);
    end
  end

  function automatic logic signed [FREQ_W-1:0] clamp_freq(logic signed [TRACK_W-1:0] value);
    if (value > TRACK_W'(FREQ_MAX)) begin
      clamp_freq = FREQ_MAX;
    end else if (value < TRACK_W'(FREQ_MIN)) begin
      clamp_freq = FREQ_MIN;
    end else begin
      clamp_freq = FREQ_W'(value);
    end
  endfunction

  function automatic logic signed [RES_W-1:0] clamp_res(logic signed [TRACK_W-1:0] value);
    if (value > TRACK_W'(RES_MAX)) begin
      clamp_res = RES_MAX;
    end else if (value < TRACK_W'(RES_MIN)) begin
      clamp_res = RES_MIN;
    end else begin
      clamp_res = RES_W'(value);
    end
  endfunction

  logic                          pv_r;
  logic                          void_r;
  logic signed [     FREQ_W-1:0] p_step_r;
  logic signed [      RES_W-1:0] p_res_r;
  logic signed [  FLL_EST_W-1:0] p_est_r;
  logic                          p_below_r;
  logic                          p_above_r;
  logic                          p_agree_r;
  logic signed [    LIMIT_W-1:0] p_clip_r;
  logic                          tv_r;
  logic signed [     FREQ_W-1:0] t_step_r;
  logic                          t_below_r;
  logic signed [      RES_W-1:0] t_res_r;
  logic signed [TRACK_RES_W-1:0] t_full_r;
  logic signed [     FREQ_W-1:0] t_fine_r;
  logic                          t_land_r;
  logic                          step_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pv_r       <= 1'b0;
      void_r     <= 1'b0;
      tv_r       <= 1'b0;
      step_sat_r <= 1'b0;
    end else begin
      pv_r <= est_use;
      void_r <= est_void;
      tv_r <= i_adv_valid;
      step_sat_r <= (est_valid && (pull_step_wide > TRACK_W'(FREQ_MAX)
                                   || pull_step_wide < TRACK_W'(FREQ_MIN)))
                  || (i_adv_valid && (track_wide > TRACK_W'(FREQ_MAX)
                                      || track_wide < TRACK_W'(FREQ_MIN)));
    end
  end

  // distance to the held estimate
  logic signed [FLL_EST_W-1:0] held_est_r;
  logic signed [  LIMIT_W-1:0] held_diff;

  assign held_diff = LIMIT_W'(est) - LIMIT_W'(held_est_r);

  always_ff @(posedge i_clk) begin
    p_step_r  <= clamp_freq(pull_step_wide);
    p_res_r   <= clamp_res(TRACK_W'(est));
    p_est_r   <= est;
    p_below_r <= LIMIT_W'(est) < limit && LIMIT_W'(est) > -limit;
    p_above_r <= LIMIT_W'(est) >= limit2 || LIMIT_W'(est) <= -limit2;
    p_agree_r <= held_diff < limit && held_diff > -limit;
    p_clip_r  <= clip;
    t_step_r  <= clamp_freq(track_wide);
    t_res_r   <= clamp_res(track_res_wide);
    t_full_r  <= TRACK_RES_W'(track_res_wide);
    t_below_r <= track_res_wide < TRACK_W'(limit) && track_res_wide > -TRACK_W'(limit);
    t_fine_r  <= clamp_freq(fine_wide);
    t_land_r  <= track_res_wide < TRACK_W'(limit2) && track_res_wide > -TRACK_W'(limit2);
  end

  // frequency, stage and counts
  logic signed [       FREQ_W-1:0] freq_r;
  stage_e                          stage_r;
  logic        [      COUNT_W-1:0] below_r;
  logic                            armed_r;
  logic                            arm_near_r;
  logic signed [      AGREE_W-1:0] agree_diff;
  logic                            t_agree;
  logic signed [  LEAVE_SUM_W-1:0] leave_sum_r;
  logic        [LEAVE_COUNT_W-1:0] leave_count_r;
  logic                            leave_due_r;
  logic signed [        RES_W-1:0] residual_r;
  logic                            active;
  logic                            cleared;
  logic                            lost;
  logic                            leave_over;
  logic signed [         FREQ_W:0] sum;
  logic signed [       FREQ_W-1:0] step;
  logic                            step_valid;
  logic signed [      SCALE_W-1:0] scaled;
  logic                            scale_sat;
  stage_e                          stage_nxt;
  logic        [      COUNT_W-1:0] below_nxt;
  logic                            armed_nxt;
  logic signed [  LEAVE_SUM_W-1:0] leave_sum_nxt;
  logic        [LEAVE_COUNT_W-1:0] leave_count_nxt;
  logic                            leave_due_nxt;
  logic                            switch_ask;
  logic                            switch_go;
  logic signed [      TRACK_W-1:0] move_limit;
  logic signed [         FREQ_W:0] fine_move;
  logic                            pull_big;
  logic                            moved_r;
  logic                            pending_r;
  logic                            pending_nxt;
  logic                            confirmed_r;
  logic                            held_valid_r;
  logic                            pull_held;
  logic        [       FREQ_W-1:0] arm_base_r;
  logic                            arm_base_ok_r;
  logic        [       FREQ_W-1:0] fine_word_r;
  logic                            fine_valid_r;
  logic                            hold_next_r;
  logic                            t_close;
  logic                            fine_hit;
  logic                            fine_update;
  logic                            fine_drop;
  logic                            fine_land;
  logic signed [         FREQ_W:0] fine_sum;
  logic signed [       FREQ_W-1:0] fine_freq;
  logic                            fine_sat;

  assign cleared = !i_cfg.enable || i_cfg.clear;
  assign active = !i_cfg.hold && !i_dropout.active;
  assign lost = i_lock_loss && stage_r == STAGE_TRACK && !i_cfg.track_only;

  // frequency of the input words, and the base of each tracking estimate
  // The step of reference g is measured against the frequency of the word that ended reference
  // g - 1. That word is on the inputs 28 clocks before the estimate of g - 1, so a frequency that
  // the input words have kept for FLL_BASE_CLOCKS clocks at that estimate is the base of the next.
  logic        [  FREQ_W-1:0] word_freq_r;
  logic        [STEADY_W-1:0] steady_r;
  logic                       steady;
  logic                       base_break;
  logic        [  FREQ_W-1:0] next_base_r;
  logic                       next_base_ok_r;
  logic        [  FREQ_W-1:0] base_r;
  logic                       base_ok_r;
  logic        [  FREQ_W-1:0] p_base_r;
  logic                       p_base_ok_r;
  logic        [SETTLE_W-1:0] quiet_r;
  logic                       quiet;
  logic signed [  FREQ_W-1:0] last_freq_r;
  logic        [  FREQ_W-1:0] other_r;
  logic                       other_ok_r;

  assign steady = steady_r == STEADY_DONE;
  assign quiet = quiet_r == SETTLE_DONE && freq_r == last_freq_r;
  assign base_break = cleared || i_rescale || i_lock_loss || i_dropout.start || i_dropout.active
                   || (i_sof_any && !i_sof_in_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_freq_r    <= '0;
      steady_r       <= '0;
      next_base_ok_r <= 1'b0;
      base_ok_r      <= 1'b0;
      p_base_ok_r    <= 1'b0;
    end else begin
      if (i_word_valid) begin
        word_freq_r <= i_word_freq;
      end
      if (i_word_valid && i_word_freq != word_freq_r) begin
        steady_r <= '0;
      end else if (!steady) begin
        steady_r <= steady_r + STEADY_W'(1'b1);
      end
      if (base_break) begin
        next_base_ok_r <= 1'b0;
        base_ok_r      <= 1'b0;
      end else if (i_adv_valid) begin
        base_r         <= next_base_r;
        base_ok_r      <= next_base_ok_r;
        next_base_r    <= word_freq_r;
        next_base_ok_r <= steady;
      end
      p_base_r    <= word_freq_r;
      p_base_ok_r <= steady && !base_break;
    end
  end

  // The input words carry the sum of F and the derotator's other terms (its frequency register
  // and ramp). Those terms are taken once FLL_SETTLE_WORDS words have passed since F last
  // changed and the words have kept one frequency for FLL_BASE_CLOCKS, and dropped when the
  // word frequency moves after that without a change of F.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r     <= '0;
      last_freq_r <= '0;
      other_ok_r  <= 1'b0;
    end else begin
      last_freq_r <= freq_r;
      if (freq_r != last_freq_r) begin
        quiet_r <= '0;
      end else if (i_word_valid && !quiet) begin
        quiet_r <= quiet_r + SETTLE_W'(1'b1);
      end
      if (cleared || i_rescale) begin
        other_ok_r <= 1'b0;
      end else if (quiet && i_word_valid && i_word_freq != word_freq_r) begin
        other_ok_r <= 1'b0;
      end else if (quiet && steady) begin
        other_r    <= word_freq_r - unsigned'(freq_r);
        other_ok_r <= 1'b1;
      end
    end
  end

  // With a confirmed frequency in pull-in, an estimate of at least the limit is held back unless
  // it lies within the limit of the one held before it. An estimate over a fade that passes the
  // signal test has a random angle, so it seldom agrees with the next, while a moved carrier
  // gives agreeing estimates because a held estimate leaves F unchanged.
  assign pull_held  = pv_r && confirmed_r && stage_r == STAGE_PULL && !p_below_r
                   && !(held_valid_r && p_agree_r);
  assign step_valid = stage_r == STAGE_PULL ? pv_r && !pull_held && !hold_next_r : tv_r;
  assign step = stage_r == STAGE_PULL ? p_step_r : t_step_r;
  assign sum = (FREQ_W + 1)'(freq_r) + (FREQ_W + 1)'(step);

  // tracking estimate against the pull-in estimate that armed the switch
  assign agree_diff = AGREE_W'(t_full_r) - AGREE_W'(arm_est_r);
  assign t_close = agree_diff < AGREE_W'(limit2) && agree_diff > -AGREE_W'(limit2);
  assign t_agree = arm_near_r || t_close;

  // A tracking estimate in pull-in measures the residual against its base, but only modulo the
  // step of the phase advance. An arming estimate over the same frequency picks the step. The
  // fine update replaces F by the base plus the pull-in gain times the estimate, so a noisy
  // pull-in update after the base drops out. Over the frequency that it set the residual must
  // then be small, so an estimate there that is not below twice the limit drops the fine update
  // instead of chaining another one on a step that may be wrong. An estimate below the limit
  // leaves F to the tracking stage, so that the switch does not wait for the words to settle.
  assign fine_hit = tv_r && stage_r == STAGE_PULL && base_ok_r && other_ok_r && !pending_r
                 && ((fine_valid_r && base_r == fine_word_r && t_land_r)
                  || (!fine_valid_r && armed_r && arm_base_ok_r && base_r == arm_base_r && t_close));
  assign fine_update = fine_hit && !t_below_r;
  assign fine_drop = tv_r && stage_r == STAGE_PULL && base_ok_r && fine_valid_r
                  && base_r == fine_word_r && !t_land_r;
  assign fine_land = fine_hit && t_land_r;
  assign fine_sum = (FREQ_W + 1)'(signed'(base_r - other_r)) + (FREQ_W + 1)'(t_fine_r);
  assign fine_sat = fine_sum > (FREQ_W + 1)'(FREQ_MAX) || fine_sum < (FREQ_W + 1)'(FREQ_MIN);
  assign fine_freq = fine_sum > (FREQ_W + 1)'(FREQ_MAX) ? FREQ_MAX
                   : fine_sum < (FREQ_W + 1)'(FREQ_MIN) ? FREQ_MIN : FREQ_W'(fine_sum);

  always_comb begin
    if (i_rescale_shift >= 4'sd0) begin
      scaled = SCALE_W'(freq_r) <<< i_rescale_shift;
    end else begin
      scaled = SCALE_W'(freq_r) >>> (-i_rescale_shift);
    end
    scale_sat = scaled > SCALE_W'(FREQ_MAX) || scaled < SCALE_W'(FREQ_MIN);
  end

  // the sum of a full set of clipped estimates against the set size times twice the limit
  assign leave_over = leave_sum_r >= LEAVE_SUM_W'(limit2) <<< LEAVE_COUNT_W
                   || leave_sum_r <= -(LEAVE_SUM_W'(limit2) <<< LEAVE_COUNT_W);

  always_comb begin
    stage_nxt       = stage_r;
    below_nxt       = below_r;
    armed_nxt       = armed_r;
    leave_sum_nxt   = leave_sum_r;
    leave_count_nxt = leave_count_r;
    leave_due_nxt   = 1'b0;
    switch_ask      = 1'b0;
    if (pv_r && stage_r == STAGE_PULL) begin
      below_nxt = p_below_r ? below_r + COUNT_W'(1'b1) : '0;
      armed_nxt = !pull_held;
      if (below_nxt == PULL_RUNS) begin
        below_nxt  = '0;
        switch_ask = 1'b1;
      end
    end else if (void_r && stage_r == STAGE_PULL) begin
      // a run without signal, as over a fade, breaks the estimates in a row and disarms
      below_nxt = '0;
      armed_nxt = 1'b0;
    end else if (pv_r) begin
      leave_sum_nxt   = leave_sum_r + LEAVE_SUM_W'(p_clip_r);
      leave_count_nxt = leave_count_r + LEAVE_COUNT_W'(1'b1);
      leave_due_nxt   = leave_count_r == LEAVE_LAST;
    end

    // a full set is judged in the clock after its last estimate, then a new set starts
    if (leave_due_r) begin
      leave_sum_nxt = '0;
      if (leave_over && !i_cfg.track_only) begin
        stage_nxt = STAGE_PULL;
      end
    end

    // The tracking estimate resolves the noise of the arming estimate, which only has to pick
    // the right step of the phase advance. So an estimate past twice the limit still counts when
    // the tracking estimate lies within twice the limit of it.
    if (tv_r && stage_r == STAGE_PULL && armed_r && t_below_r && t_agree) begin
      switch_ask = 1'b1;
    end
    if (fine_land) begin
      switch_ask = 1'b1;
    end

    // A frame that starts in the tracking stage is interpolated, so its words must not carry F
    // from both sides of a large step. The switch waits for that (switch_go), and F holds while
    // it waits.
    pending_nxt = pending_r || switch_ask;
    if (pending_nxt && switch_go) begin
      stage_nxt = STAGE_TRACK;
    end
    if (i_cfg.track_only) begin
      stage_nxt = STAGE_TRACK;
    end
    if (stage_nxt != stage_r) begin
      pending_nxt     = 1'b0;
      below_nxt       = '0;
      armed_nxt       = 1'b0;
      leave_sum_nxt   = '0;
      leave_count_nxt = '0;
      leave_due_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r        <= '0;
      stage_r       <= STAGE_PULL;
      below_r       <= '0;
      armed_r       <= 1'b0;
      leave_sum_r   <= '0;
      leave_count_r <= '0;
      leave_due_r   <= 1'b0;
      pending_r     <= 1'b0;
      residual_r    <= '0;
      o_evt         <= '0;
    end else begin
      o_evt.est_sat      <= est_sat || step_sat_r;
      o_evt.freq_sat     <= 1'b0;
      o_evt.stage_change <= 1'b0;
      if (cleared) begin
        freq_r        <= '0;
        stage_r       <= i_cfg.track_only ? STAGE_TRACK : STAGE_PULL;
        below_r       <= '0;
        armed_r       <= 1'b0;
        leave_sum_r   <= '0;
        leave_count_r <= '0;
        leave_due_r   <= 1'b0;
        pending_r     <= 1'b0;
        residual_r    <= '0;
      end else begin
        if (i_rescale) begin
          freq_r         <= scaled > SCALE_W'(FREQ_MAX) ? FREQ_MAX
                          : scaled < SCALE_W'(FREQ_MIN) ? FREQ_MIN : FREQ_W'(scaled);
          o_evt.freq_sat <= scale_sat;
        end else if (active && fine_update) begin
          freq_r         <= fine_freq;
          o_evt.freq_sat <= fine_sat;
          residual_r     <= t_res_r;
        end else if (active && step_valid) begin
          freq_r <= sum > (FREQ_W + 1)'(FREQ_MAX) ? FREQ_MAX
                  : sum < (FREQ_W + 1)'(FREQ_MIN) ? FREQ_MIN : FREQ_W'(sum);
          o_evt.freq_sat <= sum > (FREQ_W + 1)'(FREQ_MAX) || sum < (FREQ_W + 1)'(FREQ_MIN);
          residual_r <= stage_r == STAGE_PULL ? p_res_r : t_res_r;
        end

        // loss of frame lock acts in any clock, also while the loop holds
        if (lost) begin
          stage_r            <= STAGE_PULL;
          below_r            <= '0;
          armed_r            <= 1'b0;
          leave_sum_r        <= '0;
          leave_count_r      <= '0;
          leave_due_r        <= 1'b0;
          o_evt.stage_change <= 1'b1;
        end else if (active && !i_rescale) begin
          stage_r            <= stage_nxt;
          below_r            <= below_nxt;
          armed_r            <= armed_nxt;
          leave_sum_r        <= leave_sum_nxt;
          leave_count_r      <= leave_count_nxt;
          leave_due_r        <= leave_due_nxt;
          o_evt.stage_change <= stage_nxt != stage_r;
        end

        // a waiting switch is given up when the words may no longer follow F
        if (i_rescale || i_lock_loss || i_dropout.start || i_dropout.active) begin
          pending_r <= 1'b0;
        end else if (active) begin
          pending_r <= pending_nxt;
        end
      end
    end
  end

  // estimate that armed the switch, taken when the stage rule takes its estimate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_est_r     <= '0;
      arm_near_r    <= 1'b0;
      arm_base_ok_r <= 1'b0;
      prev_valid_r  <= 1'b0;
    end else if (cleared || stage_r != STAGE_PULL) begin
      prev_valid_r <= 1'b0;
    end else if (active && !i_rescale && pv_r) begin
      arm_est_r     <= p_est_r;
      arm_near_r    <= !p_above_r;
      arm_base_r    <= p_base_r;
      arm_base_ok_r <= p_base_ok_r;
      prev_valid_r  <= 1'b1;
    end
  end

  // frequency of the last fine update that stayed in pull-in, and the pull-in estimate it holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_valid_r <= 1'b0;
      hold_next_r  <= 1'b0;
    end else if (cleared || lost || i_rescale || i_lock_loss || i_dropout.start
                 || i_dropout.active || stage_r != STAGE_PULL) begin
      fine_valid_r <= 1'b0;
      hold_next_r  <= 1'b0;
    end else if (active) begin
      if (fine_update) begin
        fine_valid_r <= !fine_land;
        hold_next_r  <= !fine_land;
        fine_word_r  <= unsigned'(fine_freq) + other_r;
      end else if (step_valid || fine_drop) begin
        fine_valid_r <= 1'b0;
      end
      if ((pv_r && !fine_update) || fine_drop) begin
        hold_next_r <= 1'b0;
      end
    end
  end

  // words since the last pull-in update or clear
  // An estimate over words steered before the last update would count that update again, and
  // with short frames the loop delay spans many estimates. So an update discards the open run
  // and the estimates still in the pipeline, and a run opens only once the words have settled.
  // A dropout start discards them too, because its hold may end before they come out.
  // Reset leaves the count settled, because the derotator has applied zero since reset.
  logic [SETTLE_W-1:0] settle_r;
  logic [ BLANK_W-1:0] blank_r;

  assign pull_update = !cleared && !i_rescale && active && (step_valid || fine_update)
                    && stage_r == STAGE_PULL;
  assign settled = settle_r == SETTLE_DONE;

  // A pull-in update no larger than the tracking update of an estimate at the limit lets the
  // switch go at once, because pilot interpolation takes such a step as it takes a tracking
  // update. After a larger one the switch waits until the words have settled.
  assign move_limit = (TRACK_W'(limit) <<< (FLL_TRACK_RES_SHIFT + FLL_TRACK_SCALE))
                   >>> i_cfg.track_shift;
  assign fine_move = (FREQ_W + 1)'(fine_freq) - (FREQ_W + 1)'(freq_r);
  assign pull_big = pull_update
                 && (fine_update ? TRACK_W'(fine_move) > move_limit || TRACK_W'(fine_move) < -move_limit
                   : TRACK_W'(p_step_r) > move_limit || TRACK_W'(p_step_r) < -move_limit);
  assign switch_go = stage_r == STAGE_PULL && !pull_big && (!moved_r || settled);
  assign est_use = est_valid && blank_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_r <= 1'b0;
    end else if (cleared) begin
      moved_r <= 1'b0;
    end else if (pull_big) begin
      moved_r <= 1'b1;
    end else if (settled) begin
      moved_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= SETTLE_DONE;
      blank_r  <= '0;
    end else begin
      if (cleared || pull_update) begin
        settle_r <= '0;
      end else if (i_known_valid && !settled) begin
        settle_r <= settle_r + SETTLE_W'(1'b1);
      end
      if (pull_update || i_dropout.start) begin
        blank_r <= '1;
      end else if (blank_r != '0) begin
        blank_r <= blank_r - BLANK_W'(1'b1);
      end
    end
  end

  // frequency confirmed by a tracking stage since reset, clear or enable low
  // After a loss of frame lock the first pull-in estimate that is not held rechecks it. The
  // frequency is kept over the gap, and an estimate below twice the limit shows that it still
  // fits the channel.
  logic recheck_r;
  logic recheck_done;
  logic recheck_fail;
  logic leave_far;

  assign leave_far = active && !i_rescale && !lost && leave_due_r && leave_over
                  && !i_cfg.track_only;
  // A held loop still decides a recheck, because the estimate does not move the frequency.
  // Otherwise every frame after a loss of lock in a hold would keep its provisional mark.
  assign recheck_done = recheck_r && !cleared && !i_lock_loss && !i_dropout.active && !i_rescale
                     && pv_r && !pull_held;
  assign recheck_fail = recheck_done && p_above_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      confirmed_r <= 1'b0;
      recheck_r   <= 1'b0;
    end else begin
      if (cleared || leave_far || recheck_fail) begin
        confirmed_r <= 1'b0;
      end else if (stage_r == STAGE_TRACK) begin
        confirmed_r <= 1'b1;
      end
      if (cleared || recheck_done) begin
        recheck_r <= 1'b0;
      end else if (i_lock_loss && confirmed_r) begin
        recheck_r <= 1'b1;
      end
    end
  end

  // held estimate, dropped by a new loss of lock and outside a confirmed pull-in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      held_est_r   <= '0;
    end else if (cleared || i_lock_loss || !confirmed_r || stage_r != STAGE_PULL) begin
      held_valid_r <= 1'b0;
    end else if (active && !i_rescale && (pv_r || void_r)) begin
      held_valid_r <= pull_held;
      held_est_r   <= p_est_r;
    end
  end

  assign o_freq           = freq_r;
  assign o_confirmed      = confirmed_r;
  assign o_recheck        = recheck_r;
  assign o_recheck_pass   = recheck_done && !p_above_r;
  assign o_recheck_fail   = recheck_fail;
  assign o_interp_en      = stage_r == STAGE_TRACK;
  assign o_stat.freq      = freq_r;
  assign o_stat.tracking  = stage_r == STAGE_TRACK;
  assign o_stat.interp_en = stage_r == STAGE_TRACK;
  assign o_stat.residual  = residual_r;

`ifndef SYNTHESIS
  // the frequency moves only by a reset, an update, a rescale or a clear
  a_freq_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      freq_r
  ) |-> $past(
      !i_rst_n || cleared || i_rescale || (active && (step_valid || fine_update))
  ));

  // a stage change needs its run of estimates, a loss of lock or the track-only bit
  a_stage_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      stage_r
  ) |-> $past(
      !i_rst_n || pv_r || tv_r || pending_r || leave_due_r || cleared || lost || i_cfg.track_only
  ));

  // the tracking stage starts with no large update of F within the settle count
  a_switch_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r == STAGE_PULL && stage_nxt == STAGE_TRACK && active && !cleared && !lost && !i_rescale
    && !i_cfg.track_only |-> !pull_big && (!moved_r || settled));

  // F holds while a switch waits
  a_pending_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r && !cleared && !i_rescale |-> !pull_update);

  // estimates are at least a frame apart, so a set is judged before the next estimate
  a_leave_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_due_r && active |-> !pv_r);

  a_counts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) below_r < PULL_RUNS);

  // the set rule leaves the confirmed frequency as well as the tracking stage
  a_confirmed_leave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leave_far && !cleared |=> !confirmed_r && stage_r == STAGE_PULL);

  // a recheck ends only by its estimate or a clear
  a_recheck_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    recheck_r && !recheck_done && !cleared |=> recheck_r);

  // the settle count stops at its bound
  a_settle_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settle_r <= SETTLE_DONE);

  // a held estimate leaves F, the open run and the settle count alone
  a_held_no_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pull_held && !fine_update && !cleared && !i_rescale |-> !pull_update ##1 $stable(
      freq_r
  ));

  // a tracking estimate asks for the switch only below the limit with an arming estimate near
  // zero or near itself, or with a fine update below twice the limit
  a_track_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r == STAGE_PULL && stage_nxt == STAGE_TRACK && !pv_r && !leave_due_r && !pending_r
    && !i_cfg.track_only |-> tv_r && ((armed_r && t_below_r && t_agree) || fine_land));

  // a fine update takes the frequency of the arming estimate or of the last fine update as base,
  // and only for an estimate of at least the limit
  a_fine_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fine_update |-> base_ok_r && other_ok_r && !t_below_r
    && (base_r == arm_base_r || (fine_valid_r && base_r == fine_word_r && fine_land)));

  // a fine update that stays in pull-in holds the update of the next pull-in estimate
  a_fine_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fine_update && !fine_land && active && !cleared && !lost && !i_rescale && !i_lock_loss
    && !i_dropout.start |=> hold_next_r);

  // a held estimate neither arms the switch nor ends a recheck
  a_held_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pull_held |-> !recheck_done && !armed_nxt);

  // the leave sum is kept only in the tracking stage
  a_leave_sum_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r == STAGE_PULL |-> leave_sum_r == '0 && leave_count_r == '0);
`endif

endmodule
