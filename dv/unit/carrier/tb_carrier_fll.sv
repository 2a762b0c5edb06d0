module tb_carrier_fll;
  import rdm_pkg::*;

  localparam int WORD_PTS = TM_WORD_PTS;
  localparam real PI = 3.14159265358979323846;
  localparam int MAX_CYCLES = 2000000;
  localparam int STEER_DELAY = 40;
  // clocks from the word that closes a run to the estimate, and from the estimate to the frequency
  localparam int EST_LAT = 26;
  localparam int UPDATE_LAT = 2;
  // The acquisition target less the timing lock and frame search that the bench starts without.
  // The top-level acquisition runs reach their first frame in step after up to 9,900 symbols,
  // and the bench after 2,240 (its second frame), which leaves 12,340.
  localparam int LOCK_LIMIT_6DB = 12000;
  localparam int PILOT_Q[PILOT_SYMS] = '{
      0,
      1,
      3,
      2,
      2,
      0,
      1,
      3,
      1,
      3,
      2,
      0,
      3,
      2,
      0,
      1,
      2,
      3,
      1,
      0,
      0,
      2,
      3,
      1,
      3,
      1,
      0,
      2,
      1,
      0,
      2,
      3
  };
  localparam int ATAN[14] = '{
      32768,
      19344,
      10221,
      5188,
      2604,
      1303,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  string scenario;
  bit    enabled;

  // clock, started only for this bench's scenarios
  logic  i_clk;
  logic  i_rst_n;
  int    cycle;

  initial begin
    i_clk = 1'b0;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "";
    enabled = scenario.len() > 4 && scenario.substr(0, 3) == "fll_";
    if (enabled) begin
      forever #1 i_clk = !i_clk;
    end
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // devices: the feedforward section and the loop, wired as in rdm_carrier
  carrier_cfg_t                        cfg;
  fll_cfg_t                            fll_cfg;
  frame_cfg_t    [          1:0]       frame_cfg;
  dropout_t                            dropout;
  logic                                rescale;
  logic signed   [          3:0]       rescale_shift;
  logic                                lock_loss;
  logic                                in_valid;
  sym_t          [ WORD_PTS-1:0]       in_pts;
  logic          [   FREQ_W-1:0]       in_freq;
  logic          [   STEP_W-1:0]       in_step;
  sym_tag_t      [WORD_SYMS-1:0]       in_tags;
  logic          [  BEATS_W-1:0]       in_beats;
  logic                                ff_valid;
  sym_t          [ WORD_PTS-1:0]       ff_pts;
  sym_tag_t      [WORD_SYMS-1:0]       ff_tags;
  logic          [  BEATS_W-1:0]       ff_beats;
  carrier_stat_t                       ff_stat;
  carrier_evt_t                        ff_evt;
  logic                                interp_en;
  logic                                known_valid;
  logic          [WORD_SYMS-1:0][17:0] known_re;
  logic          [WORD_SYMS-1:0][17:0] known_im;
  logic          [WORD_SYMS-1:0]       known;
  logic                                sof_any;
  logic                                sof_in_step;
  logic          [          2:0]       sof_at;
  logic                                adv_valid;
  logic signed   [         31:0]       adv_slope;
  logic signed   [         15:0]       adv_step;
  logic                                adv_near;
  logic signed   [   FREQ_W-1:0]       fll_freq;
  fll_stat_t                           fll_stat;
  fll_evt_t                            fll_evt;
  logic                                confirmed;
  logic                                recheck;
  logic                                recheck_pass;
  logic                                recheck_fail;

  rdm_carrier_ff #(
      .WORD_PTS(WORD_PTS)
  ) u_ff (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_frame_cfg  (frame_cfg),
      .i_valid      (in_valid),
      .i_pts        (in_pts),
      .i_freq       (in_freq),
      .i_step       (in_step),
      .i_tags       (in_tags),
      .i_beats      (in_beats),
      .i_interp_en  (interp_en),
      .i_slip_en    (1'b0),
      .i_slip_limit ('0),
      .o_slip       (),
      .o_valid      (ff_valid),
      .o_pts        (ff_pts),
      .o_tags       (ff_tags),
      .o_beats      (ff_beats),
      .o_stat       (ff_stat),
      .o_evt        (ff_evt),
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
      .o_adv_near   (adv_near)
  );

  rdm_carrier_fll u_fll (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (fll_cfg),
      .i_dropout      (dropout),
      .i_rescale      (rescale),
      .i_rescale_shift(rescale_shift),
      .i_lock_loss    (lock_loss),
      .i_word_valid   (in_valid),
      .i_word_freq    (in_freq),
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
      .o_freq         (fll_freq),
      .o_interp_en    (interp_en),
      .o_confirmed    (confirmed),
      .o_recheck      (recheck),
      .o_recheck_pass (recheck_pass),
      .o_recheck_fail (recheck_fail),
      .o_stat         (fll_stat),
      .o_evt          (fll_evt)
  );

  // seeded generator
  longint unsigned rng_state = 64'h2545f4914f6cdd1d;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic real rng_uniform();
    return (real'(rng_next() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real rng_gauss();
    real u1;
    real u2;
    u1 = rng_uniform();
    u2 = rng_uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int rng_bit();
    return int'(rng_next() >> 63);
  endfunction

  // symbol stream of the scenario
  field_e sym_field    [$];
  bit     sym_sof      [$];
  bit     sym_hdr_known[$];
  bit     sym_hdr_bit  [$];
  real    tx_re        [$];
  real    tx_im        [$];
  int     sym_frame    [$];

  function automatic void push_sym(field_e field, bit sof, bit hdr_known, bit hdr_bit, int frame,
                                   real re, real im);
    sym_field.push_back(field);
    sym_sof.push_back(sof);
    sym_hdr_known.push_back(hdr_known);
    sym_hdr_bit.push_back(hdr_bit);
    sym_frame.push_back(frame);
    tx_re.push_back(re);
    tx_im.push_back(im);
  endfunction

  function automatic void build_frame(int index, frame_cfg_t c, bit hdr_known);
    real c45;
    int  period;
    c45    = 1.0 / $sqrt(2.0);
    period = 32 * (int'(c.pilot_code) + 1);
    for (int k = 0; k < int'(c.uw_len) + HDR_SYMS; k++) begin
      int  b;
      real re;
      real im;
      b  = k < int'(c.uw_len) ? int'(c.uw[k]) : rng_bit();
      re = (b ? -c45 : c45);
      im = re;
      if (k % 2 == 1) begin
        real t;
        t  = re;
        re = -im;
        im = t;
      end
      push_sym(k < int'(c.uw_len) ? FLD_UW : FLD_HDR, k == 0, k >= int'(c.uw_len) && hdr_known,
               k >= int'(c.uw_len) && hdr_known && b == 1, index, re, im);
    end
    for (int n = 0; n < int'(c.data_len); n++) begin
      if (c.pilot_en && n > 0 && n % period == 0) begin
        for (int p = 0; p < PILOT_SYMS; p++) begin
          real angle;
          angle = PI / 4.0 + PI / 2.0 * PILOT_Q[p];
          push_sym(FLD_PILOT, 1'b0, 1'b0, 1'b0, index, $cos(angle), $sin(angle));
        end
      end
      push_sym(FLD_DATA, 1'b0, 1'b0, 1'b0, index, rng_bit() ? -c45 : c45, rng_bit() ? -c45 : c45);
    end
  endfunction

  // scenario settings
  real    freq0;
  real    sps;
  real    amplitude;
  real    noise_sigma;
  int     frames;
  int     valid_percent;
  // words that the frame synchronizer holds before the carrier unit, 100 in the chip
  int     sync_words;
  bit     closed_loop;
  int     decoded_from;
  int     dropout_frame;
  int     rescale_frame;
  int     rescale_by;
  bit     expect_track;
  bit     expect_freq_sat;
  int     settle_frames;
  real    track_mean_limit;
  real    track_rms_limit;
  bit     control_test;
  int     reset_frame;
  int     jump_frame;
  real    jump_by;
  int     lock_loss_frame;
  int     hold_frame;
  int     expect_changes;
  int     quiet_until;
  // latest symbol of the switch to tracking, the bound of the carrier chapter
  int     lock_limit;
  // results of the recheck after the loss of lock: none, a pass, or a fail
  int     expect_recheck;
  int     recheck_passes;
  int     recheck_fails;
  int     lock_loss_at;
  // a fade from frame fade_from: floor_frames at the arithmetic floor, then noise_frames of noise
  // at the signal level, with no header decoded
  int     fade_from;
  int     floor_frames;
  int     noise_frames;
  real    floor_sigma;
  // F must stay within one interp_limit of its value at the loss of lock until this frame
  int     hold_until;
  int     expect_held;

  function automatic bit in_fade(int frame);
    return fade_from >= 0 && frame >= fade_from && frame < fade_from + floor_frames + noise_frames;
  endfunction

  // bit-exact model of the pull-in estimator
  bit     run_open;
  bit     seen_sof;
  int     run_lane;
  int     run_blocks;
  longint prev_re          [WORD_SYMS];
  longint prev_im          [WORD_SYMS];
  bit     prev_known       [WORD_SYMS];
  longint hist_re          [        4];
  longint hist_im          [        4];
  longint acc_re;
  longint acc_im;
  longint run_coherent;
  longint run_level;
  int     frame_k;
  int     uw_of_frame;
  longint expect_est       [        $];
  int     expect_cycle     [        $];
  // clocks in which a run of two blocks or more without signal ends, as its estimate would
  int     void_cycle       [        $];
  int     word_cycle;

  function automatic longint clamp(longint value, int width);
    longint top;
    top = (64'sd1 <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic longint wrap_signed(longint value, int width);
    longint m;
    m = value & ((64'sd1 <<< width) - 1);
    if (m >= (64'sd1 <<< (width - 1))) m -= (64'sd1 <<< width);
    return m;
  endfunction

  function automatic longint vector_angle(longint x_in, longint y_in);
    longint x;
    longint y;
    longint z;
    x = x_in;
    y = y_in;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 1 << 17;
    end
    for (int i = 0; i < 14; i++) begin
      longint xn;
      longint yn;
      if (y >= 0) begin
        xn = x + (y >>> i);
        yn = y - (x >>> i);
        z  = z + ATAN[i];
      end else begin
        xn = x - (y >>> i);
        yn = y + (x >>> i);
        z  = z - ATAN[i];
      end
      x = xn;
      y = yn;
    end
    return wrap_signed(z, 18);
  endfunction

  function automatic longint lag_gain(int n);
    longint num;
    longint den;
    num = 0;
    den = 0;
    for (int d = 1; d <= 4 && d < n; d++) begin
      num += d * (n - d);
      den += n - d;
    end
    return ((64'sd1 <<< 18) * den + num) / (2 * num);
  endfunction

  function automatic void model_block(longint z_re[WORD_SYMS], longint z_im[WORD_SYMS]);
    longint b_re;
    longint b_im;
    longint w_re;
    longint w_im;
    longint level;
    b_re  = 0;
    b_im  = 0;
    level = 0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      b_re += z_re[s];
      b_im += z_im[s];
      level += (z_re[s] < 0 ? -z_re[s] : z_re[s]) + (z_im[s] < 0 ? -z_im[s] : z_im[s]);
    end
    b_re = b_re >>> 5;
    b_im = b_im >>> 5;
    if (run_blocks == 0) begin
      for (int d = 0; d < 4; d++) begin
        hist_re[d] = 0;
        hist_im[d] = 0;
      end
      acc_re       = 0;
      acc_im       = 0;
      run_coherent = 0;
      run_level    = 0;
    end
    run_coherent += (b_re < 0 ? -b_re : b_re) + (b_im < 0 ? -b_im : b_im);
    run_level += level >> 5;
    w_re   = hist_re[0] + hist_re[1] + hist_re[2] + hist_re[3];
    w_im   = hist_im[0] + hist_im[1] + hist_im[2] + hist_im[3];
    acc_re = clamp(acc_re + ((b_re * w_re + b_im * w_im) >>> 6), 32);
    acc_im = clamp(acc_im + ((b_im * w_re - b_re * w_im) >>> 6), 32);
    for (int d = 3; d > 0; d--) begin
      hist_re[d] = hist_re[d-1];
      hist_im[d] = hist_im[d-1];
    end
    hist_re[0] = b_re;
    hist_im[0] = b_im;
    if (run_blocks < 31) run_blocks++;
  endfunction

  // a run gives an estimate only above the level floor and with coherent block sums
  function automatic bit run_signal();
    return run_level >= longint'(run_blocks) * 16 && run_coherent * 8 >= run_level * 5;
  endfunction

  // one word as the estimator sees it
  function automatic void model_word(int first, bit abort, bit settled, int rx_re[WORD_SYMS],
                                     int rx_im[WORD_SYMS]);
    longint z_re     [WORD_SYMS];
    longint z_im     [WORD_SYMS];
    bit     is_known [WORD_SYMS];
    int     sof_lane;
    sof_lane = -1;
    for (int s = 0; s < WORD_SYMS; s++) begin
      int     k;
      longint u;
      longint v;
      bit     flip;
      bit     odd;
      k = first + s;
      if (sym_sof[k]) begin
        if (sof_lane < 0) sof_lane = s;
        frame_k = 0;
        uw_of_frame = sym_frame[k];
      end
      u           = rx_re[s] + rx_im[s];
      v           = rx_im[s] - rx_re[s];
      odd         = frame_k % 2 == 1;
      flip        = 1'b0;
      is_known[s] = 1'b0;
      if (sym_field[k] == FLD_UW) begin
        flip        = frame_cfg[0].uw[frame_k];
        is_known[s] = 1'b1;
      end else if (sym_field[k] == FLD_HDR && sym_hdr_known[k]) begin
        flip        = sym_hdr_bit[k];
        is_known[s] = 1'b1;
      end
      z_re[s] = odd ? v : u;
      z_im[s] = odd ? -u : v;
      if (flip) begin
        z_re[s] = -z_re[s];
        z_im[s] = -z_im[s];
      end
      frame_k++;
    end
    if (abort) begin
      run_open = 1'b0;
    end else if (sof_lane >= 0) begin
      // frames follow one another whole here, so every frame after the first is in step, and
      // a start in the word that would close the run closes it
      if (run_open && seen_sof && run_blocks >= 2 && run_signal()) begin
        longint angle;
        angle = vector_angle(acc_re, acc_im);
        expect_est.push_back((angle * lag_gain(run_blocks)) >>> 16);
        expect_cycle.push_back(word_cycle);
      end else if (run_open && seen_sof && run_blocks >= 2) begin
        void_cycle.push_back(word_cycle + EST_LAT);
      end
      run_open   = seen_sof && settled;
      seen_sof   = 1'b1;
      run_lane   = sof_lane;
      run_blocks = 0;
    end else if (run_open) begin
      longint blk_re[WORD_SYMS];
      longint blk_im[WORD_SYMS];
      bit     full;
      full = 1'b1;
      for (int s = 0; s < WORD_SYMS; s++) begin
        int lane;
        lane = run_lane + s;
        if (lane < WORD_SYMS) begin
          blk_re[s] = prev_re[lane];
          blk_im[s] = prev_im[lane];
          full      = full && prev_known[lane];
        end else begin
          blk_re[s] = z_re[lane-WORD_SYMS];
          blk_im[s] = z_im[lane-WORD_SYMS];
          full      = full && is_known[lane-WORD_SYMS];
        end
      end
      if (full) begin
        model_block(blk_re, blk_im);
      end else begin
        if (run_blocks >= 2 && run_signal()) begin
          longint angle;
          angle = vector_angle(acc_re, acc_im);
          expect_est.push_back((angle * lag_gain(run_blocks)) >>> 16);
          expect_cycle.push_back(word_cycle);
        end else if (run_blocks >= 2) begin
          void_cycle.push_back(word_cycle + EST_LAT);
        end
        run_open = 1'b0;
      end
    end
    for (int s = 0; s < WORD_SYMS; s++) begin
      prev_re[s]    = z_re[s];
      prev_im[s]    = z_im[s];
      prev_known[s] = is_known[s];
    end
  endfunction

  // steering applied to the channel STEER_DELAY clocks late, and seen sync_words words later
  longint steer_hist[$];
  longint word_steer[$];
  longint applied;

  always @(posedge i_clk) begin
    steer_hist.push_back(i_rst_n ? longint'(fll_freq) : 64'sd0);
    if (steer_hist.size() > STEER_DELAY) void'(steer_hist.pop_front());
  end

  // residual frequency seen by the receiver, cycles per symbol
  function automatic real residual_now();
    return freq0 - real'(applied) * sps / 4294967296.0;
  endfunction

  // checks
  bit     tracked_before_clear;
  int     track_updates;
  int     errors;
  int     est_seen;
  longint last_est;
  int     freq_sat_seen;
  int     est_sat_seen;
  int     stage_changes;
  int     track_symbol;
  bit     was_tracking;

  always @(posedge i_clk) begin
    if (enabled && i_rst_n && cycle > quiet_until) begin
      if (u_fll.est_valid) begin
        if (expect_est.size() == 0) begin
          errors++;
          $error("estimate %0d not expected by the model", u_fll.est);
        end else begin
          longint want;
          int lat;
          want = expect_est.pop_front();
          lat  = cycle - expect_cycle.pop_front();
          if (lat != EST_LAT) begin
            errors++;
            $error("estimate out %0d clocks after its last word, expected %0d", lat, EST_LAT);
          end
          if (longint'(u_fll.est) != want) begin
            errors++;
            $error("estimate %0d, model %0d", u_fll.est, want);
          end
        end
        est_seen++;
        last_est = longint'(u_fll.est);
        $display("estimate %0d: %0d (%0.3e of the symbol rate), true residual %0.3e, frequency %0d",
                 est_seen, u_fll.est, real'(u_fll.est) / 4194304.0, residual_now(), fll_freq);
      end
      if (fll_evt.freq_sat) freq_sat_seen++;
      if (fll_evt.est_sat) est_sat_seen++;
      if (fll_evt.stage_change && cycle > quiet_until) begin
        stage_changes++;
        $display("stage change to %s at clock %0d", fll_stat.tracking ? "tracking" : "pull-in",
                 cycle);
      end
    end
  end

  // the frequency moves by exactly the documented step
  longint pending_est[$];
  bit     pending_turn[$];
  always @(posedge i_clk) begin
    if (enabled && i_rst_n && cycle > quiet_until) begin
      if (u_fll.est_valid) begin
        pending_est.push_back(longint'(u_fll.est));
        // an estimate after a previous one of the pull-in stage with the other sign
        pending_turn.push_back(model_no_boost(longint'(u_fll.est)));
      end
      if (fll_stat.freq != $past(
              fll_stat.freq
          ) && !$past(
              rescale
          ) && !$past(
              fll_cfg.clear
          ) && $past(
              fll_cfg.enable
          )) begin
        if (model_fine_done) begin
          if (longint'(fll_stat.freq) != model_fine_want) begin
            errors++;
            $error("fine update to %0d, expected %0d", fll_stat.freq, model_fine_want);
          end
          if (longint'(fll_stat.residual) != clamp(
                  longint'($past(adv_slope, UPDATE_LAT)) >>> 9, 16
              )) begin
            errors++;
            $error("fine update residual %0d", fll_stat.residual);
          end
        end else if (!$past(fll_stat.tracking)) begin
          longint step;
          longint want;
          if (!$past(u_fll.est_valid, UPDATE_LAT)) begin
            errors++;
            $error("pull-in update not %0d clocks after its estimate", UPDATE_LAT);
          end
          if (pending_est.size() == 0) begin
            errors++;
            $error("pull-in update without an estimate");
          end else begin
            step = (pending_est[pending_est.size()-1] <<< 13) >>> fll_cfg.pull_shift;
            // 3/2 of the step for an estimate of at least four times the limit, unless the
            // previous pull-in estimate had the other sign
            if ((pending_est[pending_est.size()-1] >= 4 * longint'(fll_cfg.interp_limit)
                 || pending_est[pending_est.size()-1] <= -4 * longint'(fll_cfg.interp_limit))
                && !pending_turn[pending_turn.size()-1])
              step = step + (step >>> 1);
            step = clamp(step, 32);
            want = clamp(longint'($past(fll_stat.freq)) + step, 32);
            if (longint'(fll_stat.freq) != want) begin
              errors++;
              $error("pull-in update to %0d, expected %0d", fll_stat.freq, want);
            end
            if (longint'(fll_stat.residual) != clamp(pending_est[pending_est.size()-1], 16)) begin
              errors++;
              $error("pull-in residual %0d", fll_stat.residual);
            end
          end
        end else if (!$past(adv_valid, UPDATE_LAT)) begin
          errors++;
          $error("tracking update not %0d clocks after its reference", UPDATE_LAT);
        end else begin
          longint want;
          want = clamp(
            longint'($past(
                fll_stat.freq
            )) + clamp(
              $past(adv_near, UPDATE_LAT) ?
                  (longint'($past(adv_step, UPDATE_LAT)) <<< 11) >>> fll_cfg.track_shift :
                  (longint'($past(adv_slope, UPDATE_LAT)) <<< 5) >>> fll_cfg.track_shift, 32
            ),
            32
          );
          if (longint'(fll_stat.freq) != want) begin
            errors++;
            $error("tracking update to %0d, expected %0d", fll_stat.freq, want);
          end
          if (longint'(fll_stat.residual) != clamp(
                  longint'($past(adv_slope, UPDATE_LAT)) >>> 9, 16
              )) begin
            errors++;
            $error("tracking residual %0d", fll_stat.residual);
          end
          track_updates++;
        end
      end
      if (($past(
              dropout.active
          ) || $past(
              fll_cfg.hold
          )) && !$past(
              rescale
          ) && fll_stat.freq != $past(
              fll_stat.freq
          )) begin
        errors++;
        $error("frequency moved during a dropout or hold");
      end
      if (($past(
              fll_cfg.clear
          ) || !$past(
              fll_cfg.enable
          )) && (fll_stat.freq != 0 || fll_stat.tracking != $past(
              fll_cfg.track_only
          ))) begin
        errors++;
        $error("clear or enable low left frequency %0d, tracking %0d", fll_stat.freq,
               fll_stat.tracking);
      end
      if ($past(rescale) && $past(fll_cfg.enable) && !$past(fll_cfg.clear)) begin
        longint want;
        longint shift;
        shift = longint'($past(rescale_shift));
        want = shift >= 0 ? clamp(longint'($past(fll_stat.freq)) <<< shift, 32) :
            longint'($past(fll_stat.freq)) >>> (-shift);
        if (longint'(fll_stat.freq) != want) begin
          errors++;
          $error("rescale by 2^%0d gave %0d, expected %0d", shift, fll_stat.freq, want);
        end else begin
          $display("rescale by 2^%0d: %0d to %0d", shift, $past(fll_stat.freq), fll_stat.freq);
        end
      end
    end
  end

  // stage model from the stage rule, fed with the checked pull-in estimates
  localparam int LEAVE_SET = 64;
  bit     model_track;
  bit     model_change;
  int     model_below;
  bit     model_pv;
  bit     model_void;
  longint model_est;
  bit     model_armed;
  longint model_arm_est;
  bit     model_prev_valid;
  bit     model_pending;
  bit     model_settled_now;
  bit     model_pull_update;
  bit     model_pull_big;
  bit     model_moved;
  bit     model_moved_now;

  // no 3/2 step after a previous pull-in estimate of the pull-in stage with the other sign
  function automatic bit model_no_boost(longint est);
    return model_prev_valid && ((est < 0) != (model_arm_est < 0));
  endfunction

  // largest pull-in move of F after which the switch need not wait, the tracking step of an
  // estimate at the limit
  function automatic longint model_move_limit();
    return (longint'(fll_cfg.interp_limit) <<< 14) >>> fll_cfg.track_shift;
  endfunction

  function automatic longint model_pull_step(longint est);
    longint step;
    longint limit;
    limit = longint'(fll_cfg.interp_limit);
    step  = (est <<< 13) >>> fll_cfg.pull_shift;
    if ((est >= 4 * limit || est <= -4 * limit) && !model_no_boost(est)) step = step + (step >>> 1);
    return clamp(step, 32);
  endfunction
  bit     model_arm_near;
  bit     model_tv;
  longint model_track_res;
  longint model_leave_sum;
  int     model_leave_count;
  bit     model_leave_due;
  int     stage_checks;
  bit     model_confirmed;
  bit     model_recheck;
  bit     model_held_valid;
  longint model_held_est;
  int     held_seen;
  // frequency of the input words, bases of the tracking estimates and fine updates
  localparam int BASE_CLOCKS = 32;
  localparam int QUIET_WORDS = 160;
  logic   [31:0] model_word_freq;
  int            model_steady;
  logic   [31:0] model_next_base;
  bit            model_next_base_ok;
  logic   [31:0] model_base;
  bit            model_base_ok;
  logic   [31:0] model_p_base;
  bit            model_p_base_ok;
  logic   [31:0] model_arm_base;
  bit            model_arm_base_ok;
  longint        model_fine_step;
  bit            model_fine_valid;
  logic   [31:0] model_fine_word;
  int            model_quiet;
  longint        model_last_freq;
  logic   [31:0] model_other;
  bit            model_other_ok;
  bit            model_hold_next;
  bit            model_fine_done;
  longint        model_fine_want;
  int            fine_seen;

  // a tracking estimate in pull-in whose base is that of the arming estimate, with the two
  // within twice the limit, or the frequency of the last fine update with the estimate itself
  // within twice the limit
  function automatic bit model_fine_hit();
    longint limit;
    longint diff;
    bit     land_band;
    limit = longint'(fll_cfg.interp_limit);
    diff  = model_track_res - model_arm_est;
    land_band = model_track_res < 2 * limit && model_track_res > -2 * limit;
    return model_tv && !model_track && model_base_ok && model_other_ok && !model_pending
        && ((model_fine_valid && model_base == model_fine_word && land_band)
         || (!model_fine_valid && model_armed && model_arm_base_ok && model_base == model_arm_base
             && diff < 2 * limit && diff > -2 * limit));
  endfunction

  // the fine update moves F only for an estimate of at least the limit
  function automatic bit model_fine();
    longint limit;
    limit = longint'(fll_cfg.interp_limit);
    return model_fine_hit() && !(model_track_res < limit && model_track_res > -limit);
  endfunction

  // an estimate over the frequency of the last fine update that is not small drops it
  function automatic bit model_fine_drop();
    longint limit;
    limit = longint'(fll_cfg.interp_limit);
    return model_tv && !model_track && model_base_ok && model_fine_valid
        && model_base == model_fine_word
        && !(model_track_res < 2 * limit && model_track_res > -2 * limit);
  endfunction

  function automatic bit model_fine_land();
    longint limit;
    limit = longint'(fll_cfg.interp_limit);
    return model_fine_hit() && model_track_res < 2 * limit && model_track_res > -2 * limit;
  endfunction

  function automatic longint model_fine_target();
    logic [31:0] loop_part;
    loop_part = model_base - model_other;
    return clamp(longint'(signed'(loop_part)) + model_fine_step, 32);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_word_freq    <= '0;
      model_steady       <= 0;
      model_next_base_ok <= 1'b0;
      model_base_ok      <= 1'b0;
      model_p_base_ok    <= 1'b0;
      model_fine_valid   <= 1'b0;
      model_hold_next    <= 1'b0;
      model_fine_done    <= 1'b0;
      model_quiet        <= 0;
      model_last_freq    <= 0;
      model_other_ok     <= 1'b0;
    end else begin
      bit break_chain;
      bit lost;
      bit fine;
      bit land;
      break_chain = fll_cfg.clear || !fll_cfg.enable || rescale || lock_loss || dropout.start
          || dropout.active || (sof_any && !sof_in_step);
      if (in_valid) model_word_freq <= in_freq;
      if (in_valid && in_freq != model_word_freq) model_steady <= 0;
      else if (model_steady < BASE_CLOCKS) model_steady <= model_steady + 1;
      if (break_chain) begin
        model_next_base_ok <= 1'b0;
        model_base_ok      <= 1'b0;
      end else if (adv_valid) begin
        model_base         <= model_next_base;
        model_base_ok      <= model_next_base_ok;
        model_next_base    <= model_word_freq;
        model_next_base_ok <= model_steady == BASE_CLOCKS;
      end
      model_p_base    <= model_word_freq;
      model_p_base_ok <= model_steady == BASE_CLOCKS && !break_chain;

      // the derotator's terms other than F, from words that carry the present F
      model_last_freq <= longint'(fll_freq);
      if (longint'(fll_freq) != model_last_freq) model_quiet <= 0;
      else if (in_valid && model_quiet < QUIET_WORDS) model_quiet <= model_quiet + 1;
      if (fll_cfg.clear || !fll_cfg.enable || rescale) begin
        model_other_ok <= 1'b0;
      end else if (model_quiet == QUIET_WORDS && longint'(fll_freq) == model_last_freq && in_valid
                   && in_freq != model_word_freq) begin
        model_other_ok <= 1'b0;
      end else if (model_quiet == QUIET_WORDS && longint'(fll_freq) == model_last_freq
                   && model_steady == BASE_CLOCKS) begin
        model_other    <= model_word_freq - 32'(fll_freq);
        model_other_ok <= 1'b1;
      end
      model_fine_step <= clamp((longint'(adv_slope) <<< 4) >>> fll_cfg.pull_shift, 32);

      // the fine update moves F when the loop is active, as every other update
      fine = model_fine();
      land = model_fine_land();
      lost = lock_loss && model_track && !fll_cfg.track_only;
      model_fine_done <= fine && fll_cfg.enable && !fll_cfg.clear && !rescale && !fll_cfg.hold
          && !dropout.active;
      model_fine_want <= model_fine_target();
      if (fll_cfg.clear || !fll_cfg.enable || lost || rescale || lock_loss || dropout.start
          || dropout.active || model_track) begin
        model_fine_valid <= 1'b0;
        model_hold_next  <= 1'b0;
      end else if (!fll_cfg.hold) begin
        if (fine) begin
          model_fine_valid <= !land;
          model_hold_next  <= !land;
          model_fine_word  <= 32'(model_fine_target()) + model_other;
          if (enabled) fine_seen++;
          $display("fine update from base %0d by %0d%s", signed'(model_base), model_fine_step,
                   land ? ", tracking stage" : "");
        end else if ((model_pv && !model_held() && !model_hold_next) || model_fine_drop()) begin
          model_fine_valid <= 1'b0;
        end
        if ((model_pv && !fine) || model_fine_drop()) model_hold_next <= 1'b0;
      end
    end
  end

  // With a confirmed frequency in pull-in, an estimate of at least the limit is held unless it
  // lies within the limit of the estimate held before it.
  function automatic bit model_held();
    longint limit;
    longint diff;
    limit = longint'(fll_cfg.interp_limit);
    diff  = model_est - model_held_est;
    return model_pv && model_confirmed && !model_track && (model_est >= limit || model_est <= -limit)
        && !(model_held_valid && diff < limit && diff > -limit);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_track       <= 1'b0;
      model_change      <= 1'b0;
      model_below       <= 0;
      model_pv          <= 1'b0;
      model_void        <= 1'b0;
      model_armed       <= 1'b0;
      model_prev_valid  <= 1'b0;
      model_pending     <= 1'b0;
      model_tv          <= 1'b0;
      model_leave_sum   <= 0;
      model_leave_count <= 0;
      model_leave_due   <= 1'b0;
      model_confirmed   <= 1'b0;
      model_recheck     <= 1'b0;
      model_held_valid  <= 1'b0;
    end else begin
      bit     next_track;
      bit     ask;
      bit     next_pending;
      bit     held;
      bit     active;
      bit     leave_over;
      bit     leave_far;
      bit     recheck_done;
      int     next_below;
      bit     next_armed;
      longint next_sum;
      int     next_count;
      bit     next_due;
      longint magnitude;
      longint track_magnitude;
      longint limit;
      longint clip;
      limit           = longint'(fll_cfg.interp_limit);
      held            = model_held();
      active          = !fll_cfg.hold && !dropout.active;
      if (enabled && held) held_seen++;

      // confirmed frequency, its recheck and the held estimate
      leave_over = model_leave_sum >= 2 * LEAVE_SET * limit
          || model_leave_sum <= -2 * LEAVE_SET * limit;
      leave_far = active && !rescale && !(lock_loss && model_track && !fll_cfg.track_only)
          && model_leave_due && !fll_cfg.track_only && leave_over;
      // a held loop still decides a recheck, the loop's dropout defers it
      recheck_done = model_recheck && !lock_loss && !dropout.active && !rescale && model_pv && !held;
      if (fll_cfg.clear || !fll_cfg.enable) begin
        model_confirmed <= 1'b0;
        model_recheck   <= 1'b0;
      end else begin
        if (leave_far || (recheck_done && (model_est >= 2 * limit || model_est <= -2 * limit))) begin
          model_confirmed <= 1'b0;
        end else if (model_track) begin
          model_confirmed <= 1'b1;
        end
        if (recheck_done) model_recheck <= 1'b0;
        else if (lock_loss && model_confirmed) model_recheck <= 1'b1;
      end
      if (fll_cfg.clear || !fll_cfg.enable || lock_loss || !model_confirmed || model_track) begin
        model_held_valid <= 1'b0;
      end else if (active && !rescale && (model_pv || model_void)) begin
        model_held_valid <= held;
        model_held_est   <= model_est;
      end
      model_void <= 1'b0;
      if (void_cycle.size() > 0 && void_cycle[0] <= cycle) begin
        model_void <= 1'b1;
        void_cycle.pop_front();
      end

      model_pv        <= u_fll.est_valid && model_blank_now == 0;
      model_est       <= longint'(u_fll.est);
      model_tv        <= u_fll.i_adv_valid;
      model_track_res <= longint'(u_fll.i_adv_slope) >>> 9;
      model_change    <= 1'b0;
      if (fll_cfg.clear || !fll_cfg.enable) begin
        model_track       <= fll_cfg.track_only;
        model_below       <= 0;
        model_armed       <= 1'b0;
        model_leave_sum   <= 0;
        model_leave_count <= 0;
        model_leave_due   <= 1'b0;
      end else if (lock_loss && model_track && !fll_cfg.track_only) begin
        model_track       <= 1'b0;
        model_below       <= 0;
        model_armed       <= 1'b0;
        model_leave_sum   <= 0;
        model_leave_count <= 0;
        model_leave_due   <= 1'b0;
        model_change      <= 1'b1;
      end else if (!rescale && !fll_cfg.hold && !dropout.active) begin
        next_track = model_track;
        next_below = model_below;
        next_armed = model_armed;
        next_sum   = model_leave_sum;
        next_count = model_leave_count;
        next_due   = 1'b0;
        magnitude  = model_est < 0 ? -model_est : model_est;
        track_magnitude = model_track_res < 0 ? -model_track_res : model_track_res;
        ask        = 1'b0;
        if (model_pv && !model_track) begin
          next_below = magnitude < limit ? model_below + 1 : 0;
          next_armed = !held;
          model_arm_est     <= model_est;
          model_arm_near    <= magnitude < 2 * limit;
          model_arm_base    <= model_p_base;
          model_arm_base_ok <= model_p_base_ok;
          if (next_below == 2) begin
            next_below = 0;
            ask        = 1'b1;
          end
        end else if (model_void && !model_track) begin
          next_below = 0;
          next_armed = 1'b0;
        end else if (model_pv) begin
          clip = model_est > 4 * limit ? 4 * limit : model_est < -4 * limit ? -4 * limit : model_est;
          next_sum   = model_leave_sum + clip;
          next_count = (model_leave_count + 1) % LEAVE_SET;
          next_due   = model_leave_count == LEAVE_SET - 1;
        end
        if (model_leave_due) begin
          $display("leave set: sum %0d against %0d", model_leave_sum, 2 * LEAVE_SET * limit);
          if (leave_over && !fll_cfg.track_only) begin
            next_track = 1'b0;
          end
          next_sum = 0;
        end
        if (model_tv && !model_track && model_armed && track_magnitude < limit
            && (model_arm_near || (model_track_res - model_arm_est < 2 * limit
                                   && model_track_res - model_arm_est > -2 * limit))) begin
          ask = 1'b1;
        end
        if (model_fine_land()) ask = 1'b1;
        // the switch waits for the words to settle after the last pull-in update
        next_pending = model_pending || ask;
        if (next_pending && !model_track && !model_pull_big && (!model_moved_now || model_settled_now))
        begin
          next_track = 1'b1;
        end
        if (fll_cfg.track_only) next_track = 1'b1;
        if (next_track != model_track) begin
          next_pending = 1'b0;
          next_below = 0;
          next_armed = 1'b0;
          next_sum   = 0;
          next_count = 0;
          next_due   = 1'b0;
        end
        model_track       <= next_track;
        model_pending     <= next_pending;
        model_below       <= next_below;
        model_armed       <= next_armed;
        model_leave_sum   <= next_sum;
        model_leave_count <= next_count;
        model_leave_due   <= next_due;
        model_change      <= next_track != model_track;
      end

      // previous pull-in estimate and the waiting switch
      if (fll_cfg.clear || !fll_cfg.enable || model_track) begin
        model_prev_valid <= 1'b0;
      end else if (!rescale && !fll_cfg.hold && !dropout.active && model_pv) begin
        model_prev_valid <= 1'b1;
      end
      if (fll_cfg.clear || !fll_cfg.enable || rescale || lock_loss || dropout.start
          || dropout.active) begin
        model_pending <= 1'b0;
      end
    end
  end

  // pilot interpolation is enabled exactly in the tracking stage
  always @(posedge i_clk) begin
    if (enabled && i_rst_n && $past(i_rst_n)) begin
      stage_checks++;
      if (interp_en !== model_track || fll_stat.interp_en !== model_track
          || fll_stat.tracking !== model_track) begin
        errors++;
        $error("stage: interp_en %0d, status interp_en %0d, tracking %0d, model stage %0d",
               interp_en, fll_stat.interp_en, fll_stat.tracking, model_track);
      end
      if (fll_evt.stage_change !== model_change) begin
        errors++;
        $error("stage_change %0d, model %0d", fll_evt.stage_change, model_change);
      end
      if (confirmed !== model_confirmed || recheck !== model_recheck) begin
        errors++;
        $error("confirmed %0d, recheck %0d, model %0d and %0d", confirmed, recheck, model_confirmed,
               model_recheck);
      end
    end
  end

  // scenarios
  function automatic frame_cfg_t make_cfg(int uw_len, int data_len, bit pilot_en, int code);
    frame_cfg_t c;
    c.uw_len = UW_LEN_W'(uw_len);
    for (int k = 0; k < UW_MAX; k++) c.uw[k] = 1'(rng_bit());
    c.data_len   = DATA_LEN_W'(data_len);
    c.pilot_en   = pilot_en;
    c.pilot_code = PILOT_CODE_W'(code);
    c.modulation = MOD_QPSK;
    return c;
  endfunction

  task automatic setup();
    real snr_db;
    int  noise_seed;
    if ($value$plusargs("NOISE_SEED=%d", noise_seed)) begin
      rng_state = rng_state ^ (64'(noise_seed) * 64'h9e3779b97f4a7c15);
    end
    frame_cfg[0]         = make_cfg(64, 1200, 1'b1, 7);
    frame_cfg[1]         = frame_cfg[0];
    freq0                = 0.02;
    sps                  = 3.3;
    amplitude            = 4000.0;
    snr_db               = 12.0;
    frames               = 14;
    valid_percent        = 100;
    sync_words           = 0;
    closed_loop          = 1'b1;
    decoded_from         = 1;
    dropout_frame        = -1;
    rescale_frame        = -1;
    rescale_by           = 0;
    expect_track         = 1'b1;
    expect_freq_sat      = 1'b0;
    settle_frames        = 8;
    track_mean_limit     = 2.0e-5;
    track_rms_limit      = 4.0e-5;
    control_test         = 1'b0;
    reset_frame          = -1;
    jump_frame           = -1;
    lock_loss_frame      = -1;
    hold_frame           = -1;
    jump_by              = 0.0;
    expect_changes       = -1;
    lock_limit           = -1;
    expect_recheck       = 0;
    lock_loss_at         = 400;
    fade_from            = -1;
    floor_frames         = 0;
    noise_frames         = 0;
    floor_sigma          = 2.0;
    hold_until           = -1;
    expect_held          = 0;
    fll_cfg.enable       = 1'b1;
    fll_cfg.hold         = 1'b0;
    fll_cfg.clear        = 1'b0;
    fll_cfg.track_only   = 1'b0;
    fll_cfg.pull_shift   = 5'd5;
    fll_cfg.track_shift  = 5'd8;
    fll_cfg.interp_limit = 16'd512;
    case (scenario)
      "fll_pull_pos": ;
      "fll_pull_neg": begin
        freq0         = -0.02;
        valid_percent = 70;
      end
      "fll_uw_only": begin
        // headers never decode, so every estimate is over the unique word alone
        frame_cfg[0]         = make_cfg(32, 900, 1'b1, 3);
        frame_cfg[1]         = frame_cfg[0];
        freq0                = 0.012;
        decoded_from         = 1000;
        frames               = 30;
        settle_frames        = 20;
        // a third of the wrap limit over the pilot period of 160 symbols
        fll_cfg.interp_limit = 16'd4369;
        track_mean_limit     = 4.0e-5;
        track_rms_limit      = 8.0e-5;
      end
      "fll_dropout": begin
        freq0         = -0.015;
        dropout_frame = 2;
      end
      "fll_rescale": begin
        freq0         = 0.018;
        rescale_frame = 3;
        rescale_by    = -1;
        frames        = 20;
        settle_frames = 11;
      end
      "fll_controls": begin
        // hold over frames 2 and 3, clear in frame 12 after the loop is tracking, enable low in
        // frame 24
        freq0         = 0.016;
        frames        = 40;
        settle_frames = 35;
        control_test  = 1'b1;
      end
      "fll_leave": begin
        // a carrier jump of 0.5% in the tracking stage sends the loop back to pull-in at the end
        // of the set of estimates that it spoils
        freq0          = 0.012;
        jump_frame     = 10;
        jump_by        = 0.005;
        frames         = 84;
        settle_frames  = 78;
        expect_changes = 3;
      end
      "fll_lock_loss": begin
        freq0           = -0.008;
        lock_loss_frame = 9;
        frames          = 18;
        settle_frames   = 14;
        expect_changes  = 3;
        expect_recheck  = 1;
      end
      "fll_lock_loss_hold": begin
        // the loop held from frame 7 on, so the recheck after the loss of lock must still be
        // decided by its estimate while the frequency stays where it is
        freq0           = -0.008;
        hold_frame      = 7;
        lock_loss_frame = 9;
        frames          = 14;
        expect_track    = 1'b0;
        expect_changes  = 2;
        expect_recheck  = 1;
      end
      "fll_lock_loss_jump": begin
        // the carrier moves by 1.2% at the loss of lock, so the recheck withdraws the frequency
        freq0           = -0.008;
        lock_loss_frame = 9;
        jump_frame      = 9;
        jump_by         = 0.012;
        frames          = 26;
        settle_frames   = 22;
        expect_changes  = 3;
        expect_recheck  = 2;
      end
      "fll_fade_noise": begin
        // after the loss of lock, 20 frames at the arithmetic floor and 500 of noise at the signal
        // level, whose runs of 2 blocks pass the signal test now and then, then the signal again
        frame_cfg[0]    = make_cfg(16, 64, 1'b0, 0);
        frame_cfg[1]    = frame_cfg[0];
        freq0           = 0.001;
        lock_loss_frame = 80;
        lock_loss_at    = 168;
        fade_from       = 80;
        floor_frames    = 20;
        noise_frames    = 500;
        frames          = 680;
        settle_frames   = 620;
        hold_until      = 680;
        expect_held     = 3;
        expect_changes  = 3;
        expect_recheck  = 1;
      end
      "fll_fade_noise_jump": begin
        // as fll_fade_noise, with the carrier 1.2% of the symbol rate away when the signal returns
        frame_cfg[0]    = make_cfg(16, 64, 1'b0, 0);
        frame_cfg[1]    = frame_cfg[0];
        freq0           = 0.001;
        lock_loss_frame = 80;
        lock_loss_at    = 168;
        fade_from       = 80;
        floor_frames    = 20;
        noise_frames    = 500;
        jump_frame      = 600;
        jump_by         = 0.012;
        frames          = 760;
        settle_frames   = 700;
        hold_until      = 600;
        expect_held     = 3;
        expect_changes  = 3;
        expect_recheck  = 2;
      end
      "fll_noise_1db": begin
        // noise alone must never send the loop back to pull-in
        frame_cfg[0]   = make_cfg(16, 2048, 1'b0, 0);
        frame_cfg[1]   = frame_cfg[0];
        freq0          = 2.0e-5;
        snr_db         = 1.0;
        decoded_from   = 0;
        frames         = 120;
        settle_frames  = 16;
        expect_changes = 1;
      end
      "fll_track_only": begin
        freq0              = 6.0e-5;
        fll_cfg.track_only = 1'b1;
        frames             = 14;
        expect_changes     = 1;
      end
      "fll_reset": begin
        // a reset in the tracking stage, with words on the inputs, then a word in the first clock
        freq0          = -0.017;
        reset_frame    = 9;
        frames         = 28;
        settle_frames  = 22;
        expect_changes = 2;
      end
      "fll_saturate": begin
        // open loop with the largest gain, so the frequency runs into its clamp
        closed_loop        = 1'b0;
        fll_cfg.pull_shift = 5'd0;
        frame_cfg[0]       = make_cfg(64, 300, 1'b0, 0);
        frame_cfg[1]       = frame_cfg[0];
        frames             = 8;
        expect_track       = 1'b0;
        expect_freq_sat    = 1'b1;
        rescale_frame      = 6;
        rescale_by         = 7;
      end
      "fll_pilots_p32": begin
        // a tracking update every 64 symbols, against a loop delay of more than 800 symbols
        frame_cfg[0]         = make_cfg(32, 2048, 1'b1, 0);
        frame_cfg[1]         = frame_cfg[0];
        freq0                = 0.01;
        frames               = 10;
        settle_frames        = 5;
        fll_cfg.interp_limit = 16'd8192;
        sync_words           = 100;
      end
      "fll_uw_only_sync": begin
        // fll_uw_only with the delay of the synchronizer, so a pull-in estimate of a frame of
        // 157 words partly measures words steered before the previous update
        frame_cfg[0]         = make_cfg(32, 900, 1'b1, 3);
        frame_cfg[1]         = frame_cfg[0];
        freq0                = 0.012;
        decoded_from         = 1000;
        frames               = 30;
        settle_frames        = 20;
        fll_cfg.interp_limit = 16'd2730;
        track_mean_limit     = 4.0e-5;
        track_rms_limit      = 8.0e-5;
        sync_words           = 100;
      end
      "fll_pull_6db": begin
        frame_cfg[0]     = make_cfg(64, 2000, 1'b1, 31);
        frame_cfg[1]     = frame_cfg[0];
        freq0            = 0.01;
        snr_db           = 6.0;
        frames           = 24;
        settle_frames    = 16;
        track_mean_limit = 4.0e-5;
        track_rms_limit  = 8.0e-5;
      end
      "fll_pull_6db_uw32", "fll_pull_6db_uw32_neg", "fll_pull_6db_uw32_s245",
          "fll_pull_6db_uw32_s275", "fll_pull_6db_uw32_s275_neg", "fll_pull_6db_uw32_s48": begin
        // the gateway acquisition frame, where the pull-in gain is 0.6 to 0.7 and the spread of
        // one estimate is about the limit, and at 4.8 samples per symbol a gain of 1.2 that
        // overshoots at every update and so takes the 3/2 step on the first estimate only
        frame_cfg[0]         = make_cfg(32, 2048, 1'b1, 31);
        frame_cfg[1]         = frame_cfg[0];
        freq0                = scenario == "fll_pull_6db_uw32_neg"
                            || scenario == "fll_pull_6db_uw32_s275_neg" ? -0.01 : 0.01;
        sps                  = scenario == "fll_pull_6db_uw32_s245" ? 2.45
                             : scenario == "fll_pull_6db_uw32_s275"
                            || scenario == "fll_pull_6db_uw32_s275_neg" ? 2.75
                             : scenario == "fll_pull_6db_uw32_s48" ? 4.8 : 2.4;
        snr_db               = 6.0;
        frames               = 16;
        settle_frames        = 10;
        sync_words           = 100;
        fll_cfg.interp_limit = 16'd606;
        track_mean_limit     = 4.0e-5;
        track_rms_limit      = 8.0e-5;
        // a gain above 1 overshoots once more with the first 3/2 step, which costs one frame
        lock_limit           = scenario == "fll_pull_6db_uw32_s48" ? LOCK_LIMIT_6DB + 2240
                             : LOCK_LIMIT_6DB;
      end
      "fll_short_uw16": begin
        // frames of 2 data symbols without pilots, so the next frame starts in the word that
        // closes a run, and the loop delay spans ten frames
        frame_cfg[0] = make_cfg(16, 2, 1'b0, 0);
        frame_cfg[1] = frame_cfg[0];
        freq0        = 0.01;
        frames       = 300;
        settle_frames = 200;
        sync_words   = 100;
        lock_limit   = 10 * (114 + 1700) + 1280;
      end
      "fll_short_uw64": begin
        frame_cfg[0] = make_cfg(64, 2, 1'b0, 0);
        frame_cfg[1] = frame_cfg[0];
        freq0        = -0.01;
        frames       = 200;
        settle_frames = 130;
        sync_words   = 100;
        lock_limit   = 10 * (162 + 1700) + 1280;
      end
      "fll_short_p32": begin
        // one pilot block in a frame of 64 data symbols
        frame_cfg[0] = make_cfg(16, 64, 1'b1, 0);
        frame_cfg[1] = frame_cfg[0];
        freq0        = 0.02;
        frames       = 150;
        settle_frames = 100;
        sync_words   = 100;
        lock_limit   = 10 * (208 + 1700) + 1280;
      end
      default:        $fatal(1, "unknown scenario %s", scenario);
    endcase
    // channel overrides of the sweeps in the long list
    void'($value$plusargs("SPS=%f", sps));
    void'($value$plusargs("FREQ0=%f", freq0));
    noise_sigma = amplitude / $sqrt(2.0 * $pow(10.0, snr_db / 10.0));
  endtask

  // The model takes each word in the clock in which the estimator does, one clock after the
  // inputs, with the loop's count of words since its last pull-in update. It is evaluated on
  // the falling edge before that clock, when the inputs of the clock are settled.
  typedef struct {
    int first;
    int re[WORD_SYMS];
    int im[WORD_SYMS];
  } model_word_t;
  localparam int SETTLE_WORDS = 160;
  localparam int BLANK_CLOCKS = 31;
  model_word_t model_words[$];
  int          model_settle;
  int          model_blank;
  int          model_blank_now;

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      model_settle    = SETTLE_WORDS;
      model_settled_now = 1'b1;
      model_pull_update = 1'b0;
      model_pull_big  = 1'b0;
      model_moved     = 1'b0;
      model_moved_now = 1'b0;
      model_blank     = 0;
      model_blank_now = 0;
      model_words.delete();
    end else begin
      bit abort;
      model_pull_update = fll_cfg.enable && !fll_cfg.clear && !rescale && !fll_cfg.hold
          && !dropout.active && !model_track
          && ((model_pv && !model_held() && !model_hold_next) || model_fine());
      abort = dropout.start || dropout.active || model_pull_update;
      model_settled_now = model_settle == SETTLE_WORDS;
      begin
        longint move;
        move = model_fine() ? model_fine_target() - longint'(fll_freq) : model_pull_step(model_est);
        model_pull_big = model_pull_update && (move > model_move_limit() || move < -model_move_limit());
      end
      model_moved_now = model_moved;
      if (!fll_cfg.enable || fll_cfg.clear) model_moved = 1'b0;
      else if (model_pull_big) model_moved = 1'b1;
      else if (model_settled_now) model_moved = 1'b0;
      if (known_valid) begin
        if (model_words.size() == 0) begin
          errors++;
          $error("estimator input word without a word from the bench");
        end else begin
          model_word_t w;
          w          = model_words.pop_front();
          word_cycle = cycle - 1;
          model_word(w.first, abort, model_settle == SETTLE_WORDS, w.re, w.im);
        end
      end else if (abort) begin
        run_open = 1'b0;
      end
      if (!fll_cfg.enable || fll_cfg.clear || model_pull_update) begin
        model_settle = 0;
      end else if (known_valid && model_settle < SETTLE_WORDS) begin
        model_settle++;
      end
      model_blank_now = model_blank;
      if (model_pull_update || dropout.start) model_blank = BLANK_CLOCKS;
      else if (model_blank > 0) model_blank--;
    end
  end

  // recheck results
  always @(posedge i_clk) begin
    if (enabled && i_rst_n) begin
      if (recheck_pass) recheck_passes++;
      if (recheck_fail) recheck_fails++;
    end
  end

  // main
  initial begin
    int  word;
    int  nwords;
    real theta;
    real track_sum;
    real track_sq;
    int  track_count;
    int  lock_symbol;
    bit  jumped;
    bit  reset_done;
    int  reset_left;
    int  frame_starts[$];
    bit  hold_started;
    longint hold_freq;
    longint hold_worst;
    longint hold_bound;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "";
    if (scenario.len() > 4 && scenario.substr(0, 3) == "fll_") begin
      errors               = 0;
      recheck_passes       = 0;
      recheck_fails        = 0;
      tracked_before_clear = 1'b0;
      quiet_until          = 0;
      jumped               = 1'b0;
      hold_started         = 1'b0;
      hold_freq            = 0;
      hold_worst           = 0;
      held_seen            = 0;
      reset_done           = 1'b0;
      reset_left           = 0;
      est_seen             = 0;
      seen_sof             = 1'b0;
      freq_sat_seen        = 0;
      est_sat_seen         = 0;
      stage_changes        = 0;
      run_open             = 1'b0;
      run_blocks           = 0;
      frame_k              = 0;
      in_valid             = 1'b0;
      in_pts               = '0;
      in_tags              = '0;
      in_beats             = '0;
      in_freq              = '0;
      dropout              = '0;
      rescale              = 1'b0;
      rescale_shift        = '0;
      lock_loss            = 1'b0;
      cfg.ff_enable        = 1'b1;
      cfg.amp_enable       = 1'b0;
      cfg.amp_target       = 16'd8192;
      for (int s = 0; s < WORD_SYMS; s++) begin
        prev_re[s]    = 0;
        prev_im[s]    = 0;
        prev_known[s] = 1'b0;
      end
      setup();
      in_step = STEP_W'(longint'($rtoi(sps / 2.0 * 4294967296.0)));
      for (int f = 0; f < frames; f++) begin
        frame_starts.push_back(sym_field.size());
        build_frame(f, frame_cfg[0], f >= decoded_from && !in_fade(f));
      end
      frame_starts.push_back(sym_field.size());
      while (sym_field.size() % WORD_SYMS != 0) begin
        push_sym(FLD_NONE, 1'b0, 1'b0, 1'b0, -1, 0.0, 0.0);
      end
      nwords  = sym_field.size() / WORD_SYMS;
      i_rst_n = 1'b0;
      repeat (4) @(posedge i_clk);
      i_rst_n <= 1'b1;
      @(posedge i_clk);

      theta       = 0.3;
      applied     = 0;
      track_sum   = 0.0;
      track_sq    = 0.0;
      track_count = 0;
      lock_symbol = -1;
      was_tracking = 1'b0;
      for (word = 0; word < nwords; word++) begin
        int rx_re [WORD_SYMS];
        int rx_im [WORD_SYMS];
        int frame;
        bit abort;
        frame = sym_frame[word*WORD_SYMS];
        while (int'(rng_next() % 100) >= valid_percent) begin
          in_valid      <= 1'b0;
          rescale       <= 1'b0;
          lock_loss     <= 1'b0;
          dropout.start <= 1'b0;
          @(posedge i_clk);
        end
        word_steer.push_back(closed_loop && steer_hist.size() > 0 ? steer_hist[0] : 0);
        applied = word_steer.size() > sync_words ? word_steer.pop_front() : 0;
        if (frame == jump_frame && !jumped) begin
          freq0  = freq0 + jump_by;
          jumped = 1'b1;
        end
        // reset for three words, which the devices ignore, then a word at once
        if (reset_left > 0) begin
          reset_left--;
          if (reset_left == 0) i_rst_n <= 1'b1;
        end else if (frame == reset_frame && !reset_done
                     && word * WORD_SYMS >= frame_starts[reset_frame] + 200) begin
          i_rst_n <= 1'b0;
          reset_left = 3;
          reset_done = 1'b1;
          run_open   = 1'b0;
          seen_sof   = 1'b0;
          expect_est.delete();
          expect_cycle.delete();
          void_cycle.delete();
          pending_est.delete();
          pending_turn.delete();
          quiet_until = cycle + 8;
          if (!fll_stat.tracking) begin
            errors++;
            $error("the reset was meant to hit the tracking stage");
          end
        end
        // dropout over the second half of a frame and the next unique word
        abort = 1'b0;
        if (dropout_frame >= 0 && word * WORD_SYMS >= frame_starts[dropout_frame] + 600
            && word * WORD_SYMS < frame_starts[dropout_frame+1] + 300) begin
          abort = 1'b1;
        end
        dropout.active <= abort;
        dropout.start  <= abort && !dropout.active;
        lock_loss <= frame == lock_loss_frame && word * WORD_SYMS >= frame_starts[frame] + lock_loss_at
                     && (word - 1) * WORD_SYMS < frame_starts[frame] + lock_loss_at;

        // F from the loss of lock on
        if (hold_until >= 0 && !hold_started && frame == lock_loss_frame
            && word * WORD_SYMS >= frame_starts[frame] + lock_loss_at) begin
          hold_started = 1'b1;
          hold_freq    = longint'(fll_freq);
        end
        if (hold_started && frame < hold_until) begin
          longint away;
          away = longint'(fll_freq) - hold_freq;
          if (away < 0) away = -away;
          if (away > hold_worst) hold_worst = away;
        end
        if (hold_frame >= 0) fll_cfg.hold <= frame >= hold_frame;
        if (control_test) begin
          fll_cfg.hold   <= frame == 2 || frame == 3;
          fll_cfg.clear  <= frame == 12 && word * WORD_SYMS < frame_starts[12] + 40;
          fll_cfg.enable <= !(frame == 24 && word * WORD_SYMS < frame_starts[24] + 40);
          if (fll_stat.tracking && frame == 12) tracked_before_clear = 1'b1;
        end
        // rescale at the middle of a frame, between two estimates
        rescale <= 1'b0;
        if (rescale_frame >= 0 && word * WORD_SYMS == ((frame_starts[rescale_frame] + 800) & ~7)) begin
          rescale       <= 1'b1;
          rescale_shift <= 4'(rescale_by);
        end
        for (int s = 0; s < WORD_SYMS; s++) begin
          int  k;
          real res;
          real c;
          real sn;
          k = word * WORD_SYMS + s;
          res = residual_now();
          c = $cos(2.0 * PI * theta);
          sn = $sin(2.0 * PI * theta);
          if (in_fade(sym_frame[k])) begin
            real sigma;
            sigma = sym_frame[k] < fade_from + floor_frames ? floor_sigma : amplitude / $sqrt(2.0);
            rx_re[s] = $rtoi(sigma * rng_gauss());
            rx_im[s] = $rtoi(sigma * rng_gauss());
          end else begin
            rx_re[s] = $rtoi(amplitude * (tx_re[k] * c - tx_im[k] * sn) + noise_sigma * rng_gauss());
            rx_im[s] = $rtoi(amplitude * (tx_re[k] * sn + tx_im[k] * c) + noise_sigma * rng_gauss());
          end
          theta = theta + res;
          theta = theta - $floor(theta);
          in_tags[s].field     <= sym_field[k];
          in_tags[s].sof       <= sym_sof[k];
          in_tags[s].eof       <= 1'b0;
          in_tags[s].aborted   <= 1'b0;
          in_tags[s].frame_id  <= FRAME_ID_W'(sym_frame[k] < 0 ? 0 : sym_frame[k] % 16);
          in_tags[s].bank      <= 1'b0;
          in_tags[s].hdr_known <= sym_hdr_known[k];
          in_tags[s].hdr_bit   <= sym_hdr_bit[k];
          in_pts[s].re         <= 16'(rx_re[s]);
          in_pts[s].im         <= 16'(rx_im[s]);
          // measured from the settle frame and at least 3,000 symbols into the tracking stage
          if (fll_stat.tracking && frame >= settle_frames && sym_field[k] == FLD_DATA
              && lock_symbol >= 0 && k >= lock_symbol + 3000) begin
            track_sum += res;
            track_sq += res * res;
            track_count++;
          end
        end
        if (lock_symbol < 0 && fll_stat.tracking) lock_symbol = word * WORD_SYMS;
        // the first word after a switch to tracking carries the F of the switch to within a
        // tracking update at the limit
        if (fll_stat.tracking && !was_tracking && !fll_cfg.track_only
            && (applied - longint'(fll_freq) > model_move_limit()
                || applied - longint'(fll_freq) < -model_move_limit())) begin
          errors++;
          $error("tracking stage from word %0d, derotated with %0d while F is %0d", word, applied,
                 fll_freq);
        end
        was_tracking = fll_stat.tracking;
        if (reset_left == 0) begin
          model_word_t w;
          w.first = word * WORD_SYMS;
          w.re    = rx_re;
          w.im    = rx_im;
          model_words.push_back(w);
        end
        in_valid <= 1'b1;
        in_freq  <= 32'(applied);
        @(posedge i_clk);
      end
      in_valid  <= 1'b0;
      rescale   <= 1'b0;
      lock_loss <= 1'b0;
      dropout   <= '0;
      repeat (80) @(posedge i_clk);

      // summary
      $display("scenario %s: %0d estimates, %0d fine updates, %0d stage changes, lock at symbol %0d",
               scenario, est_seen, fine_seen, stage_changes, lock_symbol);
      $display("%0d tracking updates checked, stage checked in %0d clocks", track_updates,
               stage_checks);
      $display("final frequency %0d, residual %0.3e of the symbol rate, tracking %0d", fll_freq,
               residual_now(), fll_stat.tracking);
      if (expect_est.size() != 0) begin
        errors++;
        $error("%0d estimates of the model never came", expect_est.size());
      end
      if (est_sat_seen != 0) begin
        errors++;
        $error("est_sat fired %0d times", est_sat_seen);
      end
      if (expect_freq_sat != (freq_sat_seen != 0)) begin
        errors++;
        $error("freq_sat fired %0d times", freq_sat_seen);
      end
      if (expect_changes >= 0 && stage_changes != expect_changes) begin
        errors++;
        $error("%0d stage changes, expected %0d", stage_changes, expect_changes);
      end
      if (reset_frame >= 0 && !reset_done) begin
        errors++;
        $error("the reset never happened");
      end
      if (control_test && (!tracked_before_clear || stage_changes != 3)) begin
        errors++;
        $error("controls: tracking before the clear %0d, %0d stage changes (3 expected)",
               tracked_before_clear, stage_changes);
      end
      $display("recheck: %0d passed, %0d failed, confirmed %0d at the end", recheck_passes,
               recheck_fails, confirmed);
      if (recheck_passes != int'(expect_recheck == 1) || recheck_fails != int'(expect_recheck == 2)
          || (expect_track && !confirmed)) begin
        errors++;
        $error("recheck results or the confirmed flag differ from the scenario");
      end
      if (hold_until >= 0) begin
        // one interp_limit in 2^-22 cycle per symbol, as F in 2^-32 cycle per sample
        hold_bound = longint'(real'(fll_cfg.interp_limit) * 1024.0 / sps);
        $display("F furthest %0d from its value at the loss of lock until frame %0d (bound %0d), %0d estimates held",
                 hold_worst, hold_until, hold_bound, held_seen);
        if (!hold_started || hold_worst > hold_bound) begin
          errors++;
          $error("F moved by %0d after the loss of lock, bound %0d", hold_worst, hold_bound);
        end
        if (held_seen < expect_held) begin
          errors++;
          $error("%0d estimates held, the scenario needs at least %0d", held_seen, expect_held);
        end
      end
      if (lock_limit >= 0 && (lock_symbol < 0 || lock_symbol > lock_limit)) begin
        errors++;
        $error("tracking stage from symbol %0d, bound %0d", lock_symbol, lock_limit);
      end
      if (expect_track) begin
        real mean;
        real rms;
        if (!fll_stat.tracking || track_count == 0) begin
          errors++;
          $error("the loop did not reach the tracking stage");
        end else begin
          mean = track_sum / track_count;
          rms  = $sqrt(track_sq / track_count);
          $display(
              "tracking over %0d data symbols: residual mean %0.3e, rms %0.3e (limits %0.1e, %0.1e)",
              track_count, mean, rms, track_mean_limit, track_rms_limit);
          if (mean > track_mean_limit || mean < -track_mean_limit || rms > track_rms_limit) begin
            errors++;
            $error("tracking residual above its limit");
          end
        end
      end
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $fatal(1, "TEST FAILED with %0d errors", errors);
      end
      $finish;
    end
  end

endmodule
