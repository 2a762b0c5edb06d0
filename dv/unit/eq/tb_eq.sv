module tb_eq;
  import rdm_pkg::*;
  import tb_eq_model_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam int PULSE_HALF = 24;
  // 20 / B_L*T symbols at 1e-3, in words
  localparam int ALLOWANCE_WORDS = 2500;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // run options
  string                         scenario = "cma_dd";
  int                            seed = 1;
  int                            words_total = 3000;
  int                            rate = 100;
  real                           snr_db = 25.0;
  string                         chan = "echo";
  string                         modulation = "qpsk";
  real                           phase_deg = 0.0;
  real                           freq = 0.0;
  int                            slip_step = 1;
  int                            data_len = 480;
  int                            uw_len = 32;
  int                            lock_word = 20;
  int                            switch_word = 1500;
  int                            measure_words = 600;
  real                           mer_min = 20.0;
  int                            cma_shift = 6;
  int                            dd_shift = 6;
  int                            mer_shift = 4;
  real                           gain = 1.0;
  real                           level_gain = 4.0;
  int                            level_words = 600;
  int                            burst_word = 2000;
  int                            level_lead = 0;
  bit                            level_toggle = 1'b0;
  bit                            debug = 1'b0;
  bit                            tap_sweep = 1'b0;
  bit                            aborts = 1'b0;
  longint                        max_cycles = 200000;

  // dut signals
  logic                          rst_n;
  eq_cfg_t                       cfg;
  frame_cfg_t  [            1:0] frame_cfg;
  demap_cfg_t                    demap_cfg;
  logic                          timing_lock;
  logic                          frame_lock;
  logic                          level_steady;
  logic                          level_mark;
  bit                            level_loud = 1'b0;
  logic        [      CNT_W-1:0] mer_sig;
  logic        [      CNT_W-1:0] mer_err;
  logic                          mer_done;
  dropout_t                      dropout;
  logic                          loss_mark;
  bit                            loss_mark_next = 1'b0;
  bit                            cut_open = 1'b0;
  bit                            mark_sent = 1'b0;
  logic signed [           15:0] track_phase;
  logic                          in_valid;
  sym_t        [GW_WORD_PTS-1:0] in_pts;
  sym_tag_t    [  WORD_SYMS-1:0] in_tags;
  logic        [    BEATS_W-1:0] in_beats;
  logic                          out_valid;
  sym_t        [  WORD_SYMS-1:0] out_syms;
  sym_tag_t    [  WORD_SYMS-1:0] out_tags;
  logic        [    BEATS_W-1:0] out_beats;
  eq_stat_t                      stat;
  eq_evt_t                       evt;

  rdm_eq #(
      .WORD_PTS(GW_WORD_PTS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_frame_cfg  (frame_cfg),
      .i_demap_cfg  (demap_cfg),
      .i_timing_lock(timing_lock),
      .i_frame_lock (frame_lock),
      .i_level_steady(level_steady),
      .i_level_mark (level_mark),
      .i_mer_sig    (mer_sig),
      .i_mer_err    (mer_err),
      .i_mer_done   (mer_done),
      .i_dropout    (dropout),
      .i_loss_mark  (loss_mark),
      .i_track_phase(track_phase),
      .i_valid      (in_valid),
      .i_pts        (in_pts),
      .i_tags       (in_tags),
      .i_beats      (in_beats),
      .o_valid      (out_valid),
      .o_syms       (out_syms),
      .o_tags       (out_tags),
      .o_beats      (out_beats),
      .o_stat       (stat),
      .o_evt        (evt)
  );

  // stimulus
  int sym_count;
  int tx_re[];
  int tx_im[];
  sym_tag_t tx_tag[];
  int tx_beats[];
  int pt_re[];
  int pt_im[];
  int slip_sym = -1;
  int fade_from = -1;
  int fade_to = -1;
  int loud_from = -1;
  int loud_to = -1;
  int burst_from = -1;
  int burst_to = -1;
  logic [63:0] uw_bits;
  mod_e data_mod;
  mod_e bank_mod[2];
  int bank_uw_len[2];
  logic [63:0] bank_uw[2];
  bit mixed = 1'b0;
  int pilot_p = 0;
  int pilot_q[32] = '{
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
  longint radius_num;
  longint radius_den;

  function automatic real gauss();
    real u1 = (real'($urandom % 1000000) + 1.0) / 1000001.0;
    real u2 = real'($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic real rc(real t);
    real beta = 0.2;
    real den;
    if (t == 0.0) return 1.0;
    den = 1.0 - (2.0 * beta * t) ** 2;
    if (den < 1e-9 && den > -1e-9) return (PI / 4.0) * $sin(PI * t) / (PI * t);
    return $sin(PI * t) / (PI * t) * $cos(PI * beta * t) / den;
  endfunction

  // build frames, the slip and the T/2 points through the channel
  task automatic build_stream();
    int n_syms = (words_total + 4) * WORD_SYMS;
    int px[8], py[8];
    longint inner, outer;
    int ch_re[], ch_im[];
    real hr[-PULSE_HALF:PULSE_HALF];
    real hi[-PULSE_HALF:PULSE_HALF];
    real path_g_re[$], path_g_im[$], path_t[$];
    real sigma;
    real th = phase_deg * PI / 180.0;

    apsk32_points(11633, 21586, px, py, inner, outer);
    tx_re = new[n_syms];
    tx_im = new[n_syms];
    tx_tag = new[n_syms];
    tx_beats = new[n_syms / WORD_SYMS + 1];
    foreach (tx_beats[i]) tx_beats[i] = 0;
    radius_num = 0;
    radius_den = 0;
    for (int i = 0, f = 0; i < n_syms; f++) begin
      int bank = mixed ? f % 2 : 0;
      int ulen = bank_uw_len[bank];
      int blocks = pilot_p > 0 ? (data_len - 1) / pilot_p : 0;
      int flen = ulen + HDR_SYMS + data_len + PILOT_SYMS * blocks;
      int data_seen = 0;
      for (int k = 0; k < flen && i < n_syms; k++, i++) begin
        sym_tag_t t = '0;
        int pos = k - ulen - HDR_SYMS;
        t.frame_id = FRAME_ID_W'(f);
        t.bank = 1'(bank);
        if (k < ulen + HDR_SYMS) begin
          int b = k < ulen ? int'(bank_uw[bank][k]) : int'($urandom % 2);
          int sr = 2896, si = 2896;
          if (k % 2 == 1) sr = -2896;
          if (b == 1) begin
            sr = -sr;
            si = -si;
          end
          tx_re[i] = sr;
          tx_im[i] = si;
          t.field = k < ulen ? FLD_UW : FLD_HDR;
          t.sof = k == 0;
        end else if (pilot_p > 0 && pos % (pilot_p + PILOT_SYMS) >= pilot_p) begin
          int q = pilot_q[pos%(pilot_p+PILOT_SYMS)-pilot_p];
          tx_re[i] = (q == 0 || q == 3) ? 2896 : -2896;
          tx_im[i] = (q == 0 || q == 1) ? 2896 : -2896;
          t.field  = FLD_PILOT;
        end else begin
          if (bank_mod[bank] == MOD_QPSK) begin
            tx_re[i] = ($urandom % 2) ? 2896 : -2896;
            tx_im[i] = ($urandom % 2) ? 2896 : -2896;
          end else begin
            int lab = $urandom % 8;
            tx_re[i] = ($urandom % 2) ? px[lab] : -px[lab];
            tx_im[i] = ($urandom % 2) ? py[lab] : -py[lab];
          end
          t.field = FLD_DATA;
          t.eof = data_seen == data_len - 1;
          t.aborted = aborts && t.eof && f % 3 == 1;
          if (data_seen == 0) tx_beats[i/WORD_SYMS] = 1 + ($urandom % 500);
          data_seen++;
        end
        tx_tag[i] = t;
        if (t.field == FLD_DATA) begin
          longint p2 = longint'(tx_re[i]) * tx_re[i] + longint'(tx_im[i]) * tx_im[i];
          radius_num += p2 * p2 / 4096;
          radius_den += p2;
        end
      end
    end

    // channel symbols, one repeated at the slip
    ch_re = new[n_syms];
    ch_im = new[n_syms];
    for (int i = 0; i < n_syms; i++) begin
      int j = (slip_sym >= 0 && i >= slip_sym) ? i - slip_step : i;
      if (j >= n_syms) j = n_syms - 1;
      ch_re[i] = tx_re[j];
      ch_im[i] = tx_im[j];
    end

    // paths (gain, delay in symbols)
    if (chan == "echo") begin
      path_g_re = '{1.0, 0.30 * $cos(0.8)};
      path_g_im = '{0.0, 0.30 * $sin(0.8)};
      path_t = '{0.0, 1.25};
    end else if (chan == "gd") begin
      path_g_re = '{0.0, -0.12, 1.0, 0.0, -0.08, 0.05};
      path_g_im = '{0.08, 0.0, 0.0, 0.18, 0.04, 0.0};
      path_t = '{-1.0, -0.5, 0.0, 0.5, 1.0, 1.5};
    end else begin
      path_g_re = '{1.0};
      path_g_im = '{0.0};
      path_t = '{0.0};
    end
    for (int n = -PULSE_HALF; n <= PULSE_HALF; n++) begin
      real ar = 0.0, ai = 0.0;
      foreach (path_t[p]) begin
        real v = rc(real'(n) / 2.0 - path_t[p]);
        ar += path_g_re[p] * v;
        ai += path_g_im[p] * v;
      end
      hr[n] = gain * (ar * $cos(th) - ai * $sin(th));
      hi[n] = gain * (ar * $sin(th) + ai * $cos(th));
    end

    sigma = 4096.0 * (10.0 ** (-snr_db / 20.0)) / $sqrt(2.0);
    pt_re = new[2 * n_syms];
    pt_im = new[2 * n_syms];
    for (int m = 0; m < 2 * n_syms; m++) begin
      real ar = 0.0, ai = 0.0;
      int word = m / GW_WORD_PTS;
      for (int k = (m - PULSE_HALF + 1) / 2; k <= (m + PULSE_HALF) / 2; k++) begin
        int n = m - 2 * k;
        if (k < 0 || k >= n_syms || n < -PULSE_HALF || n > PULSE_HALF) continue;
        ar += real'(ch_re[k]) * hr[n] - real'(ch_im[k]) * hi[n];
        ai += real'(ch_re[k]) * hi[n] + real'(ch_im[k]) * hr[n];
      end
      // a loud start that decays to the nominal level, and a loud burst
      if (word >= loud_from && word < loud_to) begin
        real env = 1.0 + (level_gain - 1.0) * real'(loud_to - word) / real'(loud_to - loud_from);
        ar = env * ar;
        ai = env * ai;
      end else if (word >= burst_from && word < burst_to) begin
        ar = level_gain * ar;
        ai = level_gain * ai;
      end
      if (word >= fade_from && word < fade_to) begin
        ar = 4096.0 / $sqrt(2.0) * gauss();
        ai = 4096.0 / $sqrt(2.0) * gauss();
      end else begin
        ar += sigma * gauss();
        ai += sigma * gauss();
      end
      if (ar > 32767.0) ar = 32767.0;
      if (ar < -32768.0) ar = -32768.0;
      if (ai > 32767.0) ai = 32767.0;
      if (ai < -32768.0) ai = -32768.0;
      if (freq != 0.0) begin
        real ramp = 2.0 * PI * freq * real'(m) / 2.0;
        real rr = ar * $cos(ramp) - ai * $sin(ramp);
        ai = ar * $sin(ramp) + ai * $cos(ramp);
        ar = rr;
      end
      pt_re[m] = int'($floor(ar + 0.5));
      pt_im[m] = int'($floor(ai + 0.5));
    end
    sym_count = n_syms;
  endtask

  // checking
  eq_model model = new();
  int      errors = 0;
  int      checked_words = 0;
  longint  cycle = 0;
  int      restarts = 0;
  int      uw_restarts = 0;
  int      acc_sat_total = 0;
  int      tap_sat_total = 0;
  int      dd_word = -1;
  int      restart_word = -1;
  int      uw_restart_word = -1;
  int      adapt_word = -1;
  bit      level_d1 = 1'b1;
  bit      level_d2 = 1'b1;
  bit      level_d3 = 1'b1;
  int      quiet_d1 = LEVEL_SETTLE;
  int      quiet_d2 = LEVEL_SETTLE;
  int      quiet_d3 = LEVEL_SETTLE;
  sym_t    tap_prev;
  logic    [3:0] tap_sel_prev;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    in_t  mi;
    out_t mo;
    mi.rst_n = rst_n;
    mi.cfg = cfg;
    mi.frame_cfg = frame_cfg;
    mi.ring1 = demap_cfg.ring1;
    mi.ring2 = demap_cfg.ring2;
    mi.timing_lock = timing_lock;
    mi.frame_lock = frame_lock;
    mi.level_steady = level_steady;
    mi.level_mark = level_mark;
    mi.mer_sig = mer_sig;
    mi.mer_err = mer_err;
    mi.mer_done = mer_done;
    mi.dropout_start = dropout.start;
    mi.dropout_active = dropout.active;
    mi.loss_mark = loss_mark;
    mi.track_phase = track_phase;
    mi.valid = in_valid;
    for (int i = 0; i < GW_WORD_PTS; i++) begin
      mi.pts_re[i] = in_pts[i].re;
      mi.pts_im[i] = in_pts[i].im;
    end
    for (int s = 0; s < WORD_SYMS; s++) mi.tags[s] = in_tags[s];
    mi.beats = in_beats;
    mo = model.step(mi);

    if (cycle > 2) begin
      if (out_valid !== mo.valid) begin
        fail($sformatf("o_valid %b, model %b", out_valid, mo.valid));
      end else if (out_valid) begin
        checked_words++;
        for (int s = 0; s < WORD_SYMS; s++) begin
          if (out_syms[s].re != mo.re[s] || out_syms[s].im != mo.im[s]) begin
            fail($sformatf(
                 "symbol %0d: (%0d, %0d), model (%0d, %0d)",
                 s,
                 out_syms[s].re,
                 out_syms[s].im,
                 mo.re[s],
                 mo.im[s]
                 ));
          end
          if (out_tags[s] !== mo.tags[s]) fail($sformatf("tag %0d differs", s));
        end
        if (out_beats !== mo.beats) fail("beats differ");
      end
      if (stat !== mo.stat) begin
        fail($sformatf(
             "stat dd %b adapting %b frozen %b tap (%0d,%0d), model %b %b %b (%0d,%0d)",
             stat.dd,
             stat.adapting,
             stat.frozen,
             stat.tap.re,
             stat.tap.im,
             mo.stat.dd,
             mo.stat.adapting,
             mo.stat.frozen,
             mo.stat.tap.re,
             mo.stat.tap.im
             ));
      end
      if (evt !== mo.evt) begin
        fail($sformatf(
             "evt restart %b uw %b acc %0d tap %0d, model %b %b %0d %0d",
             evt.restart,
             evt.uw_restart,
             evt.acc_sat,
             evt.tap_sat,
             mo.evt.restart,
             mo.evt.uw_restart,
             mo.evt.acc_sat,
             mo.evt.tap_sat
             ));
      end
    end
    if (cycle > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    // Events are counted over the cycles compared with the model. Before the first reset edge
    // the event register holds its random initial value, which differs from build to build.
    if (cycle > 2) begin
      // the write condition shown in a cycle reads the level flag and counts the words
      // received up to two cycles before
      if (stat.adapting && !level_d2) fail("adapting while the level is unsteady");
      if (stat.adapting && quiet_d2 < LEVEL_SETTLE)
        fail($sformatf("adapting %0d words after a loud word", quiet_d2));
      if (scenario == "level" && (!level_d3 || quiet_d3 < LEVEL_SETTLE)
          && cfg.tap_sel == tap_sel_prev && stat.tap != tap_prev)
        fail($sformatf("taps moved %0d words after a loud word", quiet_d3));
      if (stat.dd && dd_word < 0) dd_word = next_word;
      if (evt.restart && restart_word < 0) restart_word = next_word;
      if (stat.adapting && adapt_word < 0) adapt_word = next_word;
      restarts += int'(evt.restart);
      if (evt.restart && cut_open) fail("restart before the word after the marked word");
      uw_restarts += int'(evt.uw_restart);
      if (evt.uw_restart && uw_restart_word < 0) uw_restart_word = next_word;
      acc_sat_total += int'(evt.acc_sat);
      tap_sat_total += int'(evt.tap_sat);
    end
    level_d3 = level_d2;
    level_d2 = level_d1;
    level_d1 = level_steady;
    quiet_d3 = quiet_d2;
    quiet_d2 = quiet_d1;
    if (!rst_n) quiet_d1 = LEVEL_SETTLE;
    else if (in_valid && level_mark) quiet_d1 = 0;
    else if (in_valid) quiet_d1++;
    tap_prev = stat.tap;
    tap_sel_prev = cfg.tap_sel;
    cycle++;
  end

  // output order and quality against the sent symbols
  int     sent_words              [$];
  int     out_word = -1;
  real    err_pow = 0.0;
  real    sig_pow = 0.0;
  real    win_err = 0.0;
  real    win_sig = 0.0;
  int     measured = 0;
  int     mer_count = 0;
  longint mer_sig_acc = 0;
  longint mer_err_acc = 0;
  logic   mer_pulse = 1'b0;
  int     sof_seen_after_slip = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_words.delete();
    end else if (out_valid) begin
      real th;
      int  i;
      real yr;
      real yi;
      int  dr;
      int  di;
      th = phase_deg * PI / 180.0;
      if (sent_words.size() == 0) begin
        fail("output without an input word");
      end else begin
        out_word = sent_words.pop_front();
        for (int s = 0; s < WORD_SYMS; s++) begin
          i  = out_word * WORD_SYMS + s;
          th = phase_deg * PI / 180.0 + 2.0 * PI * freq * real'(i);
          yr = real'(out_syms[s].re) * $cos(th) + real'(out_syms[s].im) * $sin(th);
          yi = real'(out_syms[s].im) * $cos(th) - real'(out_syms[s].re) * $sin(th);
          if (tx_tag[i] != out_tags[s])
            fail($sformatf("word %0d symbol %0d has a foreign tag", out_word, s));
          if (debug && out_word % 50 == 0 && s == 0) begin
            $display("dbg word %0d y %0d %0d tx %0d %0d tap %0d %0d dd %b adapt %b mer %0.1f",
                     out_word, int'(out_syms[s].re), int'(out_syms[s].im), tx_re[i], tx_im[i],
                     int'(stat.tap.re), int'(stat.tap.im), stat.dd, stat.adapting, 10.0 * $log10
                     ((win_sig + 1.0) / (win_err + 1.0)));
            win_sig = 0.0;
            win_err = 0.0;
          end
          if (out_tags[s].field != FLD_DATA) continue;
          win_err += (yr - tx_re[i]) ** 2 + (yi - tx_im[i]) ** 2;
          win_sig += real'(tx_re[i]) ** 2 + real'(tx_im[i]) ** 2;
          if (out_word >= words_total - measure_words) begin
            err_pow += (yr - tx_re[i]) ** 2 + (yi - tx_im[i]) ** 2;
            sig_pow += real'(tx_re[i]) ** 2 + real'(tx_im[i]) ** 2;
            measured++;
          end
          // decision-based mer for the automatic switch
          begin
            slice(int'(yr), int'(yi), bank_mod[out_tags[s].bank], 11633, 21586, dr, di);
            mer_sig_acc += longint'(dr) * dr + longint'(di) * di;
            mer_err_acc += longint'((yr - dr) ** 2 + (yi - di) ** 2);
            mer_count++;
          end
        end
      end
    end
  end

  // driving
  int next_word = 0;

  task automatic drive_word(bit valid);
    in_valid = valid && next_word < words_total;
    loss_mark = loss_mark_next && in_valid;
    level_mark = level_loud && in_valid;
    if (in_valid) loss_mark_next = 1'b0;
    // the marked word still takes the old taps, so the restart waits for the word after it
    if (in_valid && mark_sent) begin
      cut_open  = 1'b0;
      mark_sent = 1'b0;
    end
    if (loss_mark) mark_sent = 1'b1;
    if (in_valid) begin
      for (int i = 0; i < GW_WORD_PTS; i++) begin
        in_pts[i].re = SYM_W'(pt_re[next_word*GW_WORD_PTS+i]);
        in_pts[i].im = SYM_W'(pt_im[next_word*GW_WORD_PTS+i]);
      end
      for (int s = 0; s < WORD_SYMS; s++) in_tags[s] = tx_tag[next_word*WORD_SYMS+s];
      in_beats = BEATS_W'(tx_beats[next_word]);
      if (rst_n) sent_words.push_back(next_word);
      next_word++;
    end else begin
      foreach (in_pts[i]) in_pts[i] = sym_t'($urandom);
      foreach (in_tags[s]) in_tags[s] = sym_tag_t'($urandom);
      in_beats = BEATS_W'($urandom);
    end
  endtask

  task automatic tick();
    @(negedge clk);
  endtask

  // one negedge per cycle: word, mer pulse
  task automatic cycle_drive(int this_rate);
    tick();
    mer_done = 1'b0;
    if (mer_count >= 256) begin
      mer_sig = CNT_W'(mer_sig_acc >>> 16);
      mer_err = CNT_W'(mer_err_acc >>> 16);
      mer_done = 1'b1;
      mer_count = 0;
      mer_sig_acc = 0;
      mer_err_acc = 0;
    end
    drive_word(int'($urandom % 100) < this_rate);
    // a new tap select in every cycle checks the readback timing against the model
    if (tap_sweep) cfg.tap_sel = 4'($urandom);
    // level flag and marked words, each on and off in turns
    if (level_toggle && $urandom % 3000 == 0) level_steady = !level_steady;
    if (level_toggle && $urandom % 3000 == 0) level_loud = !level_loud;
    // ideal tracking loop, at the phase of the word that the equalizer outputs next
    if (freq != 0.0) begin
      real turns = phase_deg / 360.0 + freq * real'(WORD_SYMS * (next_word - 2));
      track_phase = 16'(longint'($floor((turns - $floor(turns)) * 65536.0 + 0.5)));
    end
  endtask

  task automatic run_until(int word, int this_rate = -1);
    if (this_rate < 0) this_rate = rate;
    if (word > words_total) word = words_total;
    while (next_word < word) cycle_drive(this_rate);
  endtask

  task automatic drain();
    repeat (60) cycle_drive(0);
  endtask

  initial begin
    void'($value$plusargs("SCENARIO=%s", scenario));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("words=%d", words_total));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("chan=%s", chan));
    void'($value$plusargs("mod=%s", modulation));
    void'($value$plusargs("phase=%f", phase_deg));
    void'($value$plusargs("freq=%f", freq));
    void'($value$plusargs("slip=%d", slip_step));
    void'($value$plusargs("switch=%d", switch_word));
    void'($value$plusargs("measure=%d", measure_words));
    void'($value$plusargs("mer_min=%f", mer_min));
    void'($value$plusargs("cma_shift=%d", cma_shift));
    void'($value$plusargs("dd_shift=%d", dd_shift));
    void'($value$plusargs("mer_shift=%d", mer_shift));
    void'($value$plusargs("gain=%f", gain));
    void'($value$plusargs("data_len=%d", data_len));
    void'($value$plusargs("level_gain=%f", level_gain));
    void'($value$plusargs("level_words=%d", level_words));
    void'($value$plusargs("burst=%d", burst_word));
    void'($value$plusargs("level_lead=%d", level_lead));
    level_toggle = $test$plusargs("level_toggle");
    debug = $test$plusargs("debug");
    tap_sweep = $test$plusargs("tap_sweep");
    aborts = $test$plusargs("aborts");
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    uw_bits = {$urandom, $urandom};
    data_mod = modulation == "32apsk" ? MOD_32APSK : MOD_QPSK;
    mixed = $test$plusargs("mixed");
    void'($value$plusargs("pilots=%d", pilot_p));
    bank_mod[0] = data_mod;
    bank_mod[1] = mixed ? (data_mod == MOD_QPSK ? MOD_32APSK : MOD_QPSK) : data_mod;
    bank_uw_len[0] = uw_len;
    bank_uw_len[1] = mixed ? 48 : uw_len;
    bank_uw[0] = uw_bits;
    bank_uw[1] = mixed ? {$urandom, $urandom} : uw_bits;
    if (scenario == "uw_slip") slip_sym = (switch_word + 400) * WORD_SYMS + 3;
    if (scenario == "fade") begin
      fade_from = switch_word + 300;
      fade_to   = fade_from + 200;
    end
    if (scenario == "level") begin
      loud_from  = 0;
      loud_to    = level_words;
      burst_from = burst_word;
      burst_to   = burst_word + 200;
    end
    build_stream();

    rst_n = 1'b0;
    cfg = '0;
    cfg.mode = EQ_CMA;
    cfg.cma_shift = 4'(cma_shift);
    cfg.dd_shift = 4'(dd_shift);
    cfg.mer_shift = 6'(mer_shift);
    cfg.cma_radius = 16'(radius_num / radius_den);
    cfg.tap_sel = 4'd8;
    frame_cfg = '0;
    for (int b = 0; b < 2; b++) begin
      frame_cfg[b].uw_len = UW_LEN_W'(bank_uw_len[b]);
      frame_cfg[b].uw = bank_uw[b];
      frame_cfg[b].data_len = DATA_LEN_W'(data_len);
      frame_cfg[b].modulation = bank_mod[b];
      frame_cfg[b].pilot_en = pilot_p > 0;
      frame_cfg[b].pilot_code = PILOT_CODE_W'(pilot_p / PILOT_SYMS - 1);
    end
    demap_cfg = '0;
    demap_cfg.ring1 = 16'd11633;
    demap_cfg.ring2 = 16'd21586;
    timing_lock = 1'b0;
    frame_lock = 1'b0;
    level_steady = 1'b1;
    level_loud = 1'b0;
    level_mark = 1'b0;
    mer_sig = '0;
    mer_err = '0;
    mer_done = 1'b0;
    dropout = '0;
    loss_mark = 1'b0;
    mark_sent = 1'b0;
    track_phase = 16'(int'($floor(phase_deg / 360.0 * 65536.0 + 0.5)));
    in_valid = 1'b0;
    in_pts = '0;
    in_tags = '0;
    in_beats = '0;
    repeat (25) tick();
    rst_n = 1'b1;

    case (scenario)
      "cma_dd": begin
        run_until(lock_word);
        timing_lock = 1'b1;
        frame_lock  = 1'b1;
        run_until(switch_word);
        cfg.mode = EQ_DD;
        run_until(words_total);
      end
      "auto", "uw_slip", "fade", "cma_stuck": begin
        cfg.mode = EQ_AUTO;
        run_until(lock_word);
        timing_lock = 1'b1;
        frame_lock  = 1'b1;
        run_until(words_total);
      end
      "level": begin
        // loud from reset, decaying to the nominal level, and later a loud burst
        // The flag leads the marks by the words on their way to the unit.
        cfg.mode = EQ_AUTO;
        level_steady = 1'b0;
        level_loud = 1'b1;
        run_until(lock_word);
        timing_lock = 1'b1;
        frame_lock  = 1'b1;
        run_until(level_words - level_lead);
        level_steady = 1'b1;
        run_until(level_words);
        level_loud = 1'b0;
        run_until(burst_word - 10 - level_lead);
        level_steady = 1'b0;
        run_until(burst_word - 10);
        level_loud = 1'b1;
        run_until(burst_word + 210 - level_lead);
        level_steady = 1'b1;
        run_until(burst_word + 210);
        level_loud = 1'b0;
        run_until(words_total);
      end
      "ctrl": begin
        run_until(lock_word);
        timing_lock = 1'b1;
        frame_lock  = 1'b1;
        while (next_word < words_total) begin
          run_until(next_word + 40 + $urandom % 120);
          case ($urandom % 7)
            0: cfg.mode = EQ_CMA;
            1: cfg.mode = EQ_DD;
            2: cfg.mode = EQ_AUTO;
            3: cfg.mode = EQ_OFF;
            default: cfg.freeze = !cfg.freeze;
          endcase
          cfg.tap_sel = 4'($urandom);
        end
      end
      "reset": begin
        cfg.mode = EQ_AUTO;
        run_until(lock_word);
        timing_lock = 1'b1;
        frame_lock  = 1'b1;
        for (int r = 0; r < 3; r++) begin
          run_until(next_word + 300 + $urandom % 200);
          // reset for a few cycles in mid-traffic, then a word in the first cycle after it
          tick();
          rst_n = 1'b0;
          drive_word(1'b1);
          repeat (1 + $urandom % 4) begin
            tick();
            drive_word(1'b1);
          end
          tick();
          rst_n = 1'b1;
          drive_word(1'b1);
        end
        run_until(words_total);
      end
      "lock": begin
        cfg.mode = EQ_AUTO;
        run_until(lock_word);
        timing_lock = 1'b1;
        frame_lock  = 1'b1;
        // each loss is marked on a word received after it, and the lock is held until then
        run_until(next_word + 400);
        timing_lock = 1'b0;
        cut_open    = 1'b1;
        run_until(next_word + 12);
        loss_mark_next = 1'b1;
        run_until(next_word + 18);
        timing_lock = 1'b1;
        run_until(next_word + 300);
        frame_lock = 1'b0;
        cut_open   = 1'b1;
        run_until(next_word + 12);
        loss_mark_next = 1'b1;
        run_until(next_word + 8);
        frame_lock = 1'b1;
        run_until(next_word + 300);
        dropout.active = 1'b1;
        run_until(next_word + 50);
        dropout.active = 1'b0;
        run_until(next_word + 200);
        cfg.restart = 1'b1;
        run_until(next_word + 5);
        cfg.restart = 1'b0;
        run_until(next_word + 100);
        cfg.restart = 1'b1;
        cycle_drive(rate);
        cfg.restart = 1'b0;
        run_until(words_total);
      end
      "dropout": begin
        cfg.mode = EQ_AUTO;
        run_until(lock_word);
        timing_lock = 1'b1;
        frame_lock  = 1'b1;
        for (int d = 0; d < 2; d++) begin
          run_until(next_word + 400);
          // the cut ends frame lock, and the words received before it still arrive
          dropout.start  = 1'b1;
          dropout.active = 1'b1;
          cut_open       = 1'b1;
          cycle_drive(rate);
          dropout.start = 1'b0;
          frame_lock    = 1'b0;
          run_until(next_word + 30);
          dropout.active = 1'b0;
          run_until(next_word + 20);
          // on the second pass the lock is back before the first word after the cut arrives
          frame_lock = d == 1;
          run_until(next_word + 20);
          loss_mark_next = 1'b1;
          run_until(next_word + 100);
          frame_lock = 1'b1;
        end
        run_until(words_total);
      end
      "saturate": begin
        run_until(lock_word);
        timing_lock = 1'b1;
        frame_lock  = 1'b1;
        run_until(switch_word);
        cfg.mode = EQ_DD;
        run_until(words_total);
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    drain();

    // results
    begin
      real mer;
      mer = measured > 0 && err_pow > 0.0 ? 10.0 * $log10(sig_pow / err_pow) : 99.0;
      $display("scenario %s: %0d words checked, %0d restarts, %0d unique-word restarts", scenario,
               checked_words, restarts, uw_restarts);
      $display("cma radius %0d", cfg.cma_radius);
      $display("saturations: %0d accumulator, %0d tap; final dd %b", acc_sat_total, tap_sat_total,
               stat.dd);
      $display("MER over the last %0d words: %0.2f dB (%0d symbols)", measure_words, mer, measured);
      $display("adapting from word %0d, dd from word %0d, first restart at word %0d", adapt_word,
               dd_word, restart_word);
      if (checked_words < words_total / 2) fail("too few words checked");
      case (scenario)
        "cma_dd", "auto": begin
          if (mer < mer_min) fail($sformatf("MER %0.2f dB below %0.2f dB", mer, mer_min));
          if (!stat.dd) fail("not in the dd state at the end");
          if (uw_restarts != 0) fail("unexpected unique-word restart");
          if (restarts != 0) fail($sformatf("%0d unexpected restarts", restarts));
        end
        "level": begin
          if (mer < mer_min) fail($sformatf("MER %0.2f dB below %0.2f dB", mer, mer_min));
          if (!stat.dd) fail("not in the dd state at the end");
          if (restarts != 0) fail($sformatf("%0d restarts, none expected", restarts));
          if (dd_word < level_words) fail($sformatf("dd state at word %0d, before the level settled", dd_word));
        end
        "cma_stuck": begin
          // the bound of words adapted in cma, then the next window below the switch
          if (dd_word >= 0) fail("dd state reached");
          if (restart_word < adapt_word + CMA_LIMIT)
            fail($sformatf("first restart at word %0d, before the bound", restart_word));
          if (!level_toggle && (restart_word < 0 || restart_word > adapt_word + CMA_LIMIT + 100))
            fail($sformatf("first restart at word %0d, expected one window after the bound",
                           restart_word));
          if (level_toggle && restart_word < 0) fail("no restart");
        end
        "fade": begin
          if (mer < mer_min) fail($sformatf("MER %0.2f dB below %0.2f dB", mer, mer_min));
          if (!stat.dd) fail("not in the dd state at the end");
        end
        "uw_slip": begin
          // the first unique word after the slip restarts the unit, in CMA as in DD
          if (uw_restarts == 0) fail("no unique-word restart after the slip");
          else if (uw_restart_word < slip_sym / WORD_SYMS
                   || uw_restart_word > slip_sym / WORD_SYMS + ALLOWANCE_WORDS)
            fail($sformatf("unique-word restart at word %0d, slip at word %0d", uw_restart_word,
                           slip_sym / WORD_SYMS));
        end
        "lock": begin
          if (restarts < 4) fail($sformatf("%0d restarts, expected at least 4", restarts));
        end
        "dropout": begin
          if (restarts - uw_restarts != 2)
            fail($sformatf("%0d restarts besides the unique-word ones, one per marked word expected",
                           restarts - uw_restarts));
        end
        "saturate": begin
          if (acc_sat_total == 0) fail("no accumulator saturation seen");
        end
        default: ;
      endcase
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
