package tb_eq_model_pkg;
  import rdm_pkg::*;

  localparam int TAPS = 16;
  localparam int SYMS = 8;
  localparam int PTS = 16;
  localparam int DLMS = 22;
  localparam int CMA_LIMIT = 16384;
  localparam int LEVEL_SETTLE = 1024;

  typedef struct {
    logic               rst_n;
    eq_cfg_t            cfg;
    frame_cfg_t [1:0]   frame_cfg;
    logic [15:0]        ring1;
    logic [15:0]        ring2;
    logic               timing_lock;
    logic               frame_lock;
    logic               level_steady;
    logic               level_mark;
    logic [CNT_W-1:0]   mer_sig;
    logic [CNT_W-1:0]   mer_err;
    logic               mer_done;
    logic               dropout_start;
    logic               dropout_active;
    logic               loss_mark;
    logic signed [15:0] track_phase;
    logic               valid;
    int                 pts_re[PTS];
    int                 pts_im[PTS];
    sym_tag_t           tags[SYMS];
    logic [BEATS_W-1:0] beats;
  } in_t;

  typedef struct {
    logic               valid;
    int                 re[SYMS];
    int                 im[SYMS];
    sym_tag_t           tags[SYMS];
    logic [BEATS_W-1:0] beats;
    eq_stat_t           stat;
    eq_evt_t            evt;
  } out_t;

  typedef struct {
    longint             t;
    int                 win_re[48];
    int                 win_im[48];
    sym_tag_t           tags[SYMS];
    logic [BEATS_W-1:0] beats;
    int                 y_re[SYMS];
    int                 y_im[SYMS];
    int                 ysat;
    int                 e_re[SYMS];
    int                 e_im[SYMS];
    bit                 dd;
    int                 esat;
    bit                 filtered;
  } word_t;

  typedef struct {
    longint at;
    longint c0_re, c0_im, cm_re, cm_im, cp_re, cp_im;
  } check_t;

  // helpers
  function automatic longint floor_shift(longint v, int s);
    return v >>> s;
  endfunction

  function automatic longint sat(longint v, int bits, ref bit flag);
    longint hi = (longint'(1) << (bits - 1)) - 1;
    longint lo = -(longint'(1) << (bits - 1));
    if (v > hi) begin
      flag = 1;
      return hi;
    end
    if (v < lo) begin
      flag = 1;
      return lo;
    end
    return v;
  endfunction

  // phasor of a 16-bit phase, quarter-wave table of 1,024 steps per turn
  function automatic void phasor(input logic [15:0] phase, output int wr, output int wi);
    int  c = ((int'(phase) + 32) & 16'hffff) >> 6;
    int  q = c >> 8;
    real angle = 2.0 * 3.14159265358979323846 * real'(c % 256) / 1024.0;
    int  ct = int'($floor(16384.0 * $cos(angle) + 0.5));
    int  st = int'($floor(16384.0 * $sin(angle) + 0.5));
    case (q)
      0: begin
        wr = ct;
        wi = st;
      end
      1: begin
        wr = -st;
        wi = ct;
      end
      2: begin
        wr = -ct;
        wi = -st;
      end
      default: begin
        wr = st;
        wi = -ct;
      end
    endcase
  endfunction

  // slicer of the demapper constellations (nearest point by ring and sector)
  function automatic int coord(int r, int c);
    return (r * c + 16384) >>> 15;
  endfunction

  function automatic int ring_clamp(int ring);
    if (ring < 4096) return 4096;
    if (ring > 32767) return 32767;
    return ring;
  endfunction

  function automatic void apsk32_points(input int ring1, input int ring2, output int px[8],
                                        output int py[8], output longint inner,
                                        output longint outer);
    int rin = int'(rdm_demap_apsk_pkg::INNER_32APSK);
    int rmid = (rin * ring_clamp(ring1) + 2048) >>> 12;
    int rout = (rin * ring_clamp(ring2) + 2048) >>> 12;
    px[0] = coord(rout, 32138);
    py[0] = coord(rout, 6393);
    px[1] = coord(rout, 27246);
    py[1] = coord(rout, 18205);
    px[2] = coord(rout, 6393);
    py[2] = coord(rout, 32138);
    px[3] = coord(rout, 18205);
    py[3] = coord(rout, 27246);
    px[4] = coord(rmid, 31651);
    py[4] = coord(rmid, 8481);
    px[5] = coord(rmid, 23170);
    py[5] = coord(rmid, 23170);
    px[6] = coord(rin, 23170);
    py[6] = coord(rin, 23170);
    px[7] = coord(rmid, 8481);
    py[7] = coord(rmid, 31651);
    inner = longint'(rin + rmid) * longint'(rin + rmid);
    outer = longint'(rmid + rout) * longint'(rmid + rout);
  endfunction

  function automatic bit above(longint x, longint y, longint c, longint s);
    return y * c >= x * s;
  endfunction

  function automatic void slice(input int zr, input int zi, input mod_e m, input int ring1,
                                input int ring2, output int dr, output int di);
    longint x = zr < 0 ? -zr : zr;
    longint y = zi < 0 ? -zi : zi;
    int px, py;
    case (m)
      MOD_QPSK: begin
        px = 2896;
        py = 2896;
      end
      MOD_8PSK: begin
        px = y >= x ? 1568 : 3784;
        py = y >= x ? 3784 : 1568;
      end
      MOD_32APSK: begin
        int tx[8], ty[8];
        longint inner, outer, p4;
        int label;
        apsk32_points(ring1, ring2, tx, ty, inner, outer);
        p4 = 4 * (x * x + y * y);
        if (p4 < inner) label = 6;
        else if (p4 >= outer) begin
          if (!above(x, y, 30274, 12540)) label = 0;
          else if (!(y >= x)) label = 1;
          else if (!above(x, y, 12540, 30274)) label = 3;
          else label = 2;
        end else if (!above(x, y, 28378, 16384)) label = 4;
        else if (above(x, y, 16384, 28378)) label = 7;
        else label = 5;
        px = tx[label];
        py = ty[label];
      end
      default: $fatal(1, "model: 16APSK slicing is not modelled");
    endcase
    dr = zr < 0 ? -px : px;
    di = zi < 0 ? -py : py;
  endfunction

  // model
  class eq_model;
    // registered control inputs
    eq_cfg_t cfg_r;
    bit timing_r, frame_r, dropout_r, restart_prev_r, timing_prev_r, frame_prev_r;
    bit level_r;
    int settle_r;
    int cma_words_r;
    bit miss_r;
    bit held_r;
    bit marked_r;
    int fresh_r;
    bit done_r, pass_r;
    logic [95:0] shifted_r;
    logic [31:0] sig_r;
    bit dd_flag_r;
    bit uw_fail_r;
    bit uw_miss_r;

    // taps
    longint acc_re[TAPS], acc_im[TAPS];
    int tap_sat_r;

    // point history
    int hist_re[3][PTS], hist_im[3][PTS];
    sym_tag_t held_tags[SYMS];
    logic [BEATS_W-1:0] held_beats;
    bit have_word;

    // unique-word check
    int k_last;
    bit started;
    longint acc_c[6];

    word_t words[$];
    check_t checks[$];
    logic [15:0] phase_hist[longint];
    longint cyc;

    // visible outputs
    out_t vis;
    int rb_re[TAPS], rb_im[TAPS];

    function new();
      cyc = 0;
      do_reset();
      vis.valid = 0;
    endfunction

    function void load_start();
      foreach (acc_re[k]) begin
        acc_re[k] = (k == 8) ? (longint'(1) << 30) : 0;
        acc_im[k] = 0;
      end
    endfunction

    function void do_reset();
      cfg_r = '0;
      timing_r = 0;
      frame_r = 0;
      dropout_r = 0;
      level_r = 0;
      settle_r = LEVEL_SETTLE;
      cma_words_r = 0;
      miss_r = 0;
      restart_prev_r = 0;
      timing_prev_r = 0;
      frame_prev_r = 0;
      held_r = 0;
      marked_r = 0;
      fresh_r = 0;
      done_r = 0;
      pass_r = 0;
      dd_flag_r = 0;
      uw_fail_r = 0;
      uw_miss_r = 0;
      load_start();
      tap_sat_r = 0;
      foreach (hist_re[i, j]) begin
        hist_re[i][j] = 0;
        hist_im[i][j] = 0;
      end
      have_word = 0;
      k_last = 127;
      started = 0;
      words.delete();
      checks.delete();
    endfunction

    function bit dd_state();
      return cfg_r.mode == EQ_DD || (cfg_r.mode == EQ_AUTO && dd_flag_r);
    endfunction

    function bit adapt_state(bit restart);
      return timing_r && frame_r && !dropout_r && !cfg_r.freeze && cfg_r.mode != EQ_OFF
          && level_r && settle_r == LEVEL_SETTLE && fresh_r == DLMS - 1 && !restart;
    endfunction

    function void round_taps();
      foreach (acc_re[k]) begin
        longint rr = (acc_re[k] + 32768) >>> 16;
        longint ri = (acc_im[k] + 32768) >>> 16;
        rb_re[k] = int'(rr > 32767 ? 32767 : rr);
        rb_im[k] = int'(ri > 32767 ? 32767 : ri);
      end
    endfunction

    // filter of one word with the current taps
    function void filter(ref word_t w);
      w.ysat = 0;
      for (int s = 0; s < SYMS; s++) begin
        longint sr = 0, si = 0;
        bit f;
        for (int k = 0; k < TAPS; k++) begin
          int idx = 24 + 2 * s - k;
          longint cr = acc_re[k] >>> 16;
          longint ci = acc_im[k] >>> 16;
          sr += longint'(w.win_re[idx]) * cr - longint'(w.win_im[idx]) * ci;
          si += longint'(w.win_re[idx]) * ci + longint'(w.win_im[idx]) * cr;
        end
        f = 0;
        w.y_re[s] = int'(sat((sr + 8192) >>> 14, 16, f));
        w.ysat += f;
        f = 0;
        w.y_im[s] = int'(sat((si + 8192) >>> 14, 16, f));
        w.ysat += f;
      end
    endfunction

    function void error(ref word_t w, input bit dd, input frame_cfg_t fc[2], input int ring1,
                        input int ring2);
      int wr, wi;
      logic [15:0] ph;
      ph = phase_hist.exists(w.t + 7) ? phase_hist[w.t+7] : 16'h0;
      phasor(ph, wr, wi);
      w.dd   = dd;
      w.esat = 0;
      for (int s = 0; s < SYMS; s++) begin
        field_e fld = w.tags[s].field;
        bit use_it = fld inside {FLD_UW, FLD_HDR, FLD_PILOT, FLD_DATA};
        longint yr = w.y_re[s], yi = w.y_im[s];
        w.e_re[s] = 0;
        w.e_im[s] = 0;
        if (!use_it) continue;
        if (!dd) begin
          longint q = yr * yr + yi * yi;
          longint d = (q >>> 12) - (fld == FLD_DATA ? longint'(cfg_r.cma_radius) : 64'sd4096);
          bit f1 = 0, f2 = 0;
          w.e_re[s] = int'(sat((yr * d + 8192) >>> 14, 12, f1));
          w.e_im[s] = int'(sat((yi * d + 8192) >>> 14, 12, f2));
          w.esat += f1 + f2;
        end else begin
          longint zr = (yr * wr + yi * wi + 8192) >>> 14;
          longint zi = (yi * wr - yr * wi + 8192) >>> 14;
          bit s1 = 0, s2 = 0, f1 = 0, f2 = 0;
          int sr = int'(sat(zr, 16, s1));
          int si = int'(sat(zi, 16, s2));
          int dr, di;
          longint ur, ui;
          mod_e m = fld == FLD_DATA ? fc[w.tags[s].bank].modulation : MOD_QPSK;
          slice(sr, si, m, ring1, ring2, dr, di);
          ur = zr - dr;
          ui = zi - di;
          w.e_re[s] = int'(sat((ur * wr - ui * wi + 32768) >>> 16, 12, f1));
          w.e_im[s] = int'(sat((ui * wr + ur * wi + 32768) >>> 16, 12, f2));
          w.esat += s1 + s2 + f1 + f2;
        end
      end
    endfunction

    function int write(input word_t w);
      int n = 0;
      int shift = w.dd ? cfg_r.dd_shift : cfg_r.cma_shift;
      for (int k = 0; k < TAPS; k++) begin
        longint gr = 0, gi = 0;
        longint nr, ni;
        bit f1 = 0, f2 = 0;
        for (int s = 0; s < SYMS; s++) begin
          int idx = 24 + 2 * s - k;
          gr += longint'(w.e_re[s]) * w.win_re[idx] + longint'(w.e_im[s]) * w.win_im[idx];
          gi += longint'(w.e_im[s]) * w.win_re[idx] - longint'(w.e_re[s]) * w.win_im[idx];
        end
        nr = acc_re[k] - ((gr * 16) >>> shift);
        ni = acc_im[k] - ((gi * 16) >>> shift);
        acc_re[k] = sat(nr, 32, f1);
        acc_im[k] = sat(ni, 32, f2);
        n += f1 + f2;
      end
      return n;
    endfunction

    // unique-word terms of one output word
    function void uw_word(input word_t w, input frame_cfg_t fc[2]);
      int sof_pos = -1;
      int k[SYMS];
      longint sum[6] = '{default: 0};
      bit sof_word = 0, end_word = 0;
      for (int s = 0; s < SYMS; s++) if (w.tags[s].sof) sof_pos = s;
      for (int s = 0; s < SYMS; s++) begin
        if (sof_pos >= 0 && s >= sof_pos) k[s] = s - sof_pos;
        else k[s] = (k_last + 1 + s > 127) ? 127 : k_last + 1 + s;
      end
      k_last   = k[SYMS-1];
      sof_word = sof_pos >= 0;
      for (int s = 0; s < SYMS; s++) begin
        int len = fc[w.tags[s].bank].uw_len;
        logic [63:0] pat = fc[w.tags[s].bank].uw;
        longint u = longint'(w.y_re[s]) + w.y_im[s];
        longint v = longint'(w.y_im[s]) - w.y_re[s];
        if (w.tags[s].field != FLD_UW || k[s] >= len) continue;
        if (k[s] == len - 1) end_word = 1;
        for (int c = 0; c < 3; c++) begin
          int j = k[s] + (c == 0 ? 0 : (c == 1 ? -1 : 1));
          longint tr, ti;
          if (j < 0 || j >= len) continue;
          if (j % 2 == 1) begin
            tr = v;
            ti = -u;
          end else begin
            tr = u;
            ti = v;
          end
          if (pat[j]) begin
            tr = -tr;
            ti = -ti;
          end
          sum[2*c] += tr;
          sum[2*c+1] += ti;
        end
      end
      for (int i = 0; i < 6; i++) acc_c[i] = sof_word ? sum[i] : acc_c[i] + sum[i];
      if (end_word && (started || sof_word)) begin
        check_t ck;
        ck.at = w.t + 18;
        ck.c0_re = acc_c[0];
        ck.c0_im = acc_c[1];
        ck.cm_re = acc_c[2];
        ck.cm_im = acc_c[3];
        ck.cp_re = acc_c[4];
        ck.cp_im = acc_c[5];
        checks.push_back(ck);
      end
      if (end_word) started = 0;
      else if (sof_word) started = 1;
    endfunction

    function longint power(longint re, longint im);
      longint a = re >>> 8, b = im >>> 8;
      return a * a + b * b;
    endfunction

    // one clock: inputs of this cycle in, outputs visible in this cycle out
    function out_t step(input in_t in);
      out_t o;
      bit dd_c, adapt_c, restart_c, load_c, write_c, fail_c, filtered_c;
      int ysat_vis, esat_vis, tapsat_nxt;
      frame_cfg_t fc[2];
      word_t w;

      fc[0] = in.frame_cfg[0];
      fc[1] = in.frame_cfg[1];
      phase_hist[cyc] = in.track_phase;
      if (phase_hist.exists(cyc - 40)) phase_hist.delete(cyc - 40);

      o = vis;
      o.valid = 0;
      o.stat.tap.re = 16'(rb_re[in.cfg.tap_sel]);
      o.stat.tap.im = 16'(rb_im[in.cfg.tap_sel]);
      round_taps();

      dd_c = dd_state();
      restart_c = (cfg_r.restart && !restart_prev_r) || (timing_prev_r && !timing_r)
          || (frame_prev_r && !frame_r) || uw_fail_r || (cma_words_r == CMA_LIMIT && miss_r);
      adapt_c = adapt_state(restart_c);
      load_c = restart_c || cfg_r.mode == EQ_OFF;
      write_c = 0;
      fail_c = 0;
      ysat_vis = 0;
      esat_vis = 0;
      tapsat_nxt = 0;

      // outputs and scheduled work of this cycle
      foreach (words[i]) begin
        if (words[i].t + 8 == cyc) begin
          o.valid = 1;
          o.re = words[i].y_re;
          o.im = words[i].y_im;
          o.tags = words[i].tags;
          o.beats = words[i].beats;
          ysat_vis = words[i].ysat;
        end
        if (words[i].t + 17 == cyc) esat_vis = words[i].esat;
      end

      if (in.rst_n) begin
        foreach (words[i]) begin
          if (words[i].t + 1 == cyc) filter(words[i]);
          if (words[i].t + 8 == cyc) uw_word(words[i], fc);
          if (words[i].t + 16 == cyc) error(words[i], dd_c, fc, in.ring1, in.ring2);
        end
        foreach (checks[i]) begin
          if (checks[i].at == cyc) begin
            longint p0 = power(checks[i].c0_re, checks[i].c0_im);
            longint pm = power(checks[i].cm_re, checks[i].cm_im);
            longint pp = power(checks[i].cp_re, checks[i].cp_im);
            // in CMA a failure restarts only after a failure on the unique word before
            if (adapt_c) begin
              bit missed = pm > p0 || pp > p0;
              fail_c = missed && (dd_c || uw_miss_r);
              uw_miss_r = missed && !fail_c;
            end
          end
        end
      end

      // status and events seen next cycle
      vis.stat.dd = dd_c;
      vis.stat.adapting = adapt_c;
      vis.stat.frozen = cfg_r.freeze;
      vis.evt.restart = restart_c;
      vis.evt.uw_restart = uw_fail_r;
      vis.evt.acc_sat = EVT_W'(ysat_vis + esat_vis);
      vis.evt.tap_sat = EVT_W'(tap_sat_r);

      if (!in.rst_n) begin
        do_reset();
        vis.stat = '0;
        vis.evt  = '0;
        round_taps();
        cyc++;
        return o;
      end

      // accumulator write, for the word filtered 21 words before the one filtered now
      filtered_c = 0;
      foreach (words[i]) begin
        if (words[i].t + 1 == cyc) begin
          filtered_c = 1;
          words[i].filtered = 1;
          if (i >= DLMS - 1 && adapt_c && !load_c) begin
            if (!words[i-DLMS+1].filtered) $fatal(1, "model: write of a word never filtered");
            write_c = 1;
            tapsat_nxt = write(words[i-DLMS+1]);
          end
        end
      end
      if (load_c) begin
        load_start();
        uw_miss_r = 0;
      end
      tap_sat_r = tapsat_nxt;

      // control registers
      begin
        bit pass_n = done_r && (shifted_r <= 96'(sig_r));
        bit miss_n = done_r && (shifted_r > 96'(sig_r));
        bit done_n = in.mer_done && frame_r;
        // words adapted in EQ_AUTO without the switch, before the dd flag moves
        if (restart_c || cfg_r.mode != EQ_AUTO || dd_flag_r) cma_words_r = 0;
        else if (filtered_c && adapt_c && cma_words_r != CMA_LIMIT) cma_words_r++;
        miss_r = miss_n;
        if (restart_c || cfg_r.mode != EQ_AUTO) dd_flag_r = 0;
        else if (pass_r) dd_flag_r = 1;
        pass_r = pass_n;
        done_r = done_n;
        shifted_r = 96'(in.mer_err) << cfg_r.mer_shift;
        sig_r = in.mer_sig;
        if (restart_c || !level_r || settle_r != LEVEL_SETTLE) fresh_r = 0;
        else if (filtered_c && fresh_r != DLMS - 1) fresh_r++;
        // words after the last word received at an unsteady level
        if (in.valid && in.level_mark) settle_r = 0;
        else if (in.valid && settle_r != LEVEL_SETTLE) settle_r++;
        restart_prev_r = cfg_r.restart;
        timing_prev_r = timing_r;
        frame_prev_r = frame_r;
        cfg_r = in.cfg;
        // frame and timing lock held from a loss to the word after the first word received after it
        timing_r = (in.timing_lock || held_r) && !(in.valid && marked_r);
        frame_r = (in.frame_lock || held_r) && !(in.valid && marked_r);
        if (in.valid && marked_r) begin
          held_r   = 0;
          marked_r = 0;
        end else begin
          if (in.frame_lock && in.timing_lock) held_r = 1;
          if (in.valid && in.loss_mark) marked_r = 1;
        end
        dropout_r = in.dropout_active;
        level_r = in.level_steady;
        uw_fail_r = fail_c;
      end

      // input word
      if (in.valid) begin
        if (have_word) begin
          w.t = cyc;
          for (int i = 0; i < PTS; i++) begin
            w.win_re[i] = hist_re[1][i];
            w.win_im[i] = hist_im[1][i];
            w.win_re[16+i] = hist_re[0][i];
            w.win_im[16+i] = hist_im[0][i];
            w.win_re[32+i] = in.pts_re[i];
            w.win_im[32+i] = in.pts_im[i];
          end
          w.tags = held_tags;
          w.beats = held_beats;
          w.filtered = 0;
          words.push_back(w);
        end
        hist_re[2] = hist_re[1];
        hist_im[2] = hist_im[1];
        hist_re[1] = hist_re[0];
        hist_im[1] = hist_im[0];
        hist_re[0] = in.pts_re;
        hist_im[0] = in.pts_im;
        held_tags  = in.tags;
        held_beats = in.beats;
        have_word  = 1;
      end

      while (words.size() > DLMS + 2 && words[0].t + 17 < cyc) void'(words.pop_front());
      while (checks.size() > 0 && checks[0].at < cyc) void'(checks.pop_front());
      cyc++;
      return o;
    endfunction
  endclass

endpackage
