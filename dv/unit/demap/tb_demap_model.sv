package tb_demap_model_pkg;
  import rdm_pkg::*;

  localparam int QPSK_AMP = 2896;
  localparam int NVAR_RESET = 16384;
  localparam int LLR_LIMIT = 31;
  localparam int SLOT_W = LLR_PER_SYM * LLR_W;

  typedef struct {
    sym_t [WORD_SYMS-1:0]     syms;
    sym_tag_t [WORD_SYMS-1:0] tags;
    logic [BEATS_W-1:0]       beats;
  } word_t;

  typedef struct {
    longint                        cycle;
    logic [BEAT_LLRS*LLR_W-1:0]    llr;
    logic [WORD_SYMS*2*SOFT_W-1:0] soft_syms;
    beat_info_t                    info;
    int                            sat;
  } beat_t;

  typedef struct {
    longint cycle;
    longint mer_sig;
    longint mer_err;
    int     nvar;
    bit     nvar_sat;
  } window_t;

  // constellations of the demapper chapter, first quadrant, index = label
  class constellation;
    int px[4][8];
    int py[4][8];
    int r1_16;
    int r2_16;
    int r1_32;
    int r2_32;
    int r3_32;

    static function int clamp_ring(int g);
      return (g < 'h1000) ? 'h1000 : (g > 'h7fff) ? 'h7fff : g;
    endfunction

    static function int radius(int inner, int g);
      return (inner * clamp_ring(g) + 2048) >> 12;
    endfunction

    static function int cs(int r, int c);
      return int'((longint'(r) * c + 16384) >>> 15);
    endfunction

    // cos and sin of k pi/48, as round(2^15 cos), from the chapter's table
    static function void trig(int angle48, output int c, output int s);
      case (angle48)
        3: begin
          c = 32138;
          s = 6393;
        end  // pi/16
        4: begin
          c = 31651;
          s = 8481;
        end  // pi/12
        6: begin
          c = 30274;
          s = 12540;
        end  // pi/8
        9: begin
          c = 27246;
          s = 18205;
        end  // 3pi/16
        12: begin
          c = 23170;
          s = 23170;
        end  // pi/4
        15: begin
          c = 18205;
          s = 27246;
        end  // 5pi/16
        18: begin
          c = 12540;
          s = 30274;
        end  // 3pi/8
        20: begin
          c = 8481;
          s = 31651;
        end  // 5pi/12
        21: begin
          c = 6393;
          s = 32138;
        end  // 7pi/16
        default: $fatal(1, "no angle %0d", angle48);
      endcase
    endfunction

    function void put(int m, int k, int r, int angle48);
      int c;
      int s;
      trig(angle48, c, s);
      px[m][k] = cs(r, c);
      py[m][k] = cs(r, s);
    endfunction

    function void build(int ring1, int ring2);
      r1_16 = 1792;
      r2_16 = radius(1792, ring1);
      r1_32 = 1184;
      r2_32 = radius(1184, ring1);
      r3_32 = radius(1184, ring2);
      put(0, 0, 4096, 12);
      put(1, 0, 4096, 6);
      put(1, 1, 4096, 18);
      put(2, 0, r2_16, 12);
      put(2, 1, r2_16, 4);
      put(2, 2, r2_16, 20);
      put(2, 3, r1_16, 12);
      put(3, 0, r3_32, 3);
      put(3, 1, r3_32, 9);
      put(3, 2, r3_32, 21);
      put(3, 3, r3_32, 15);
      put(3, 4, r2_32, 4);
      put(3, 5, r2_32, 12);
      put(3, 6, r1_32, 12);
      put(3, 7, r2_32, 20);
    endfunction

    static function int bits(int m);
      return m + 2;
    endfunction

    static function int labels(int m);
      return 1 << m;
    endfunction

    // is the angle of (x, y) at least the angle of (c, s)
    static function bit at_least(longint x, longint y, int c, int s);
      return y * c >= x * s;
    endfunction

    // hard decision of the slicer rules
    function void slice(int m, int re, int im, output int dr, output int di);
      longint x;
      longint y;
      longint p4;
      int k;
      x  = (re < 0) ? -re : re;
      y  = (im < 0) ? -im : im;
      p4 = 4 * (x * x + y * y);
      k  = 0;
      case (m)
        1: k = (y >= x) ? 1 : 0;
        2: begin
          if (p4 < longint'(r1_16 + r2_16) * (r1_16 + r2_16)) k = 3;
          else if (!at_least(x, y, 28378, 16384)) k = 1;
          else if (at_least(x, y, 16384, 28378)) k = 2;
          else k = 0;
        end
        3: begin
          if (p4 < longint'(r1_32 + r2_32) * (r1_32 + r2_32)) k = 6;
          else if (p4 >= longint'(r2_32 + r3_32) * (r2_32 + r3_32)) begin
            if (!at_least(x, y, 30274, 12540)) k = 0;
            else if (!(y >= x)) k = 1;
            else if (!at_least(x, y, 12540, 30274)) k = 3;
            else k = 2;
          end else if (!at_least(x, y, 28378, 16384)) k = 4;
          else if (at_least(x, y, 16384, 28378)) k = 7;
          else k = 5;
        end
        default: k = 0;
      endcase
      dr = (re < 0) ? -px[m][k] : px[m][k];
      di = (im < 0) ? -py[m][k] : py[m][k];
    endfunction

    // exact max-log metric differences, bit 0 first
    function void deltas(int m, int re, int im, output longint d[5]);
      longint x;
      longint y;
      longint own[8];
      longint flip_re[8];
      longint flip_im[8];
      longint best;
      longint best_re;
      longint best_im;
      int n;
      x = (re < 0) ? -re : re;
      y = (im < 0) ? -im : im;
      n = labels(m);
      best = 64'h7fffffffffffffff;
      best_re = best;
      best_im = best;
      for (int k = 0; k < n; k++) begin
        longint e;
        e = longint'(px[m][k]) * px[m][k] + longint'(py[m][k]) * py[m][k];
        own[k] = e - 2 * x * px[m][k] - 2 * y * py[m][k];
        flip_re[k] = e + 2 * x * px[m][k] - 2 * y * py[m][k];
        flip_im[k] = e - 2 * x * px[m][k] + 2 * y * py[m][k];
        if (own[k] < best) best = own[k];
        if (flip_re[k] < best_re) best_re = flip_re[k];
        if (flip_im[k] < best_im) best_im = flip_im[k];
      end
      for (int b = 0; b < 5; b++) d[b] = 0;
      d[0] = (re < 0) ? best - best_re : best_re - best;
      d[1] = (im < 0) ? best - best_im : best_im - best;
      for (int b = 2; b < bits(m); b++) begin
        longint zero;
        longint one;
        int t;
        t = bits(m) - 1 - b;
        zero = 64'h7fffffffffffffff;
        one = zero;
        for (int k = 0; k < n; k++) begin
          if ((k >> t) & 1) begin
            if (own[k] < one) one = own[k];
          end else begin
            if (own[k] < zero) zero = own[k];
          end
        end
        d[b] = one - zero;
      end
    endfunction
  endclass

  // reference of the demapper and the mer estimator, written from their specification
  class demap_model;
    bit           has_apsk;
    int           mer_win;
    bit           nvar_override;
    int           nvar_cfg;
    int           mods          [2];
    constellation points;

    int           nvar_est;
    int           win_len;
    longint       win_count;
    longint       sum_err;
    longint       sum_sig;
    beat_t        beats         [$];
    window_t      windows       [$];
    int           windows_done;
    int           beats_made;
    int           sats;
    int           nvar_sats;

    function new(bit apsk);
      has_apsk = apsk;
      mer_win = 3;
      nvar_override = 0;
      nvar_cfg = 0;
      mods = '{0, 0};
      points = new();
      points.build('h2900, 'h4500);
      windows_done = 0;
      beats_made = 0;
      sats = 0;
      nvar_sats = 0;
      reset();
    endfunction

    function void reset();
      nvar_est  = NVAR_RESET;
      win_len   = 0;
      win_count = 0;
      sum_err   = 0;
      sum_sig   = 0;
      beats.delete();
      windows.delete();
    endfunction

    function int nvar_in_use();
      return nvar_override ? nvar_cfg : nvar_est;
    endfunction

    function int modulation(sym_tag_t tag);
      int m;
      m = mods[tag.bank];
      if (!has_apsk && m >= 2) m = 0;
      return m;
    endfunction

    static function int recip_entry(int index);
      real mantissa;
      mantissa = 1.0 + (real'(index) + 0.5) / 32.0;
      return int'($floor(65536.0 * 1.0 / mantissa + 0.5));
    endfunction

    // scaled and clamped llr of one metric difference
    static function int llr(longint d, int nvar, output bit sat);
      int v;
      int e;
      int index;
      longint u;
      longint q;
      v = (nvar == 0) ? 1 : nvar;
      e = 0;
      for (int b = 0; b < 16; b++) if (v >= (1 << b)) e = b;
      index = ((v << (15 - e)) >> 10) & 31;
      u = d >>> e;
      if (u > 131072) u = 131072;
      if (u < -131072) u = -131072;
      q   = (u * longint'(recip_entry(index)) + (longint'(1) << 24)) >>> 25;
      sat = 0;
      if (q > LLR_LIMIT) begin
        q   = LLR_LIMIT;
        sat = 1;
      end else if (q < -LLR_LIMIT) begin
        q   = -LLR_LIMIT;
        sat = 1;
      end
      check_scale(d, v, int'(q), sat);
      if (q == 0 && d != 0) q = d > 0 ? 1 : -1;
      return int'(q);
    endfunction

    // the table llr against the exact d / (2^9 v); the mantissa intervals are 1/32 wide, so the
    // reciprocal is within 1/64 of exact
    static function void check_scale(longint d, int v, int q, bit sat);
      real exact;
      real bound;
      exact = real'(d) / (512.0 * real'(v));
      bound = 0.5 + 0.016 * (exact < 0.0 ? -exact : exact) + 0.01;
      if (!sat && ((real'(q) - exact) > bound || (exact - real'(q)) > bound)) begin
        $fatal(1, "llr %0d of difference %0d at variance %0d is far from %f", q, d, v, exact);
      end
      if (sat && (exact < 0.0 ? -exact : exact) < 30.0) begin
        $fatal(1, "llr of difference %0d at variance %0d clamped, exact %f", d, v, exact);
      end
    endfunction

    static function int clamp_win(int w);
      return (w < 3) ? 3 : (w > 16) ? 16 : w;
    endfunction

    function void mer_symbol(int m, int re, int im, longint cycle);
      int dr;
      int di;
      longint er;
      longint ei;
      if (win_count == 0) win_len = clamp_win(mer_win);
      points.slice(m, re, im, dr, di);
      er = re - dr;
      ei = im - di;
      sum_err += er * er + ei * ei;
      sum_sig += longint'(dr) * dr + longint'(di) * di;
      win_count++;
      if (win_count == (longint'(1) << win_len)) begin
        window_t w;
        w.cycle = cycle;
        w.mer_sig = sum_sig >> 16;
        w.mer_err = sum_err >> 16;
        w.nvar_sat = (sum_err >> (win_len + 10)) > 65535;
        w.nvar = w.nvar_sat ? 65535 : int'(sum_err >> (win_len + 10));
        windows.push_back(w);
        windows_done++;
        nvar_sats += w.nvar_sat;
        nvar_est  = w.nvar;
        win_count = 0;
        sum_err   = 0;
        sum_sig   = 0;
      end
    endfunction

    function void word(word_t w, longint cycle);
      beat_t b;
      int j;
      int nvar;
      bit found;
      bit sat;
      int value;
      int m;
      longint d[5];
      nvar = nvar_in_use();
      b.cycle = cycle;
      b.llr = '0;
      b.soft_syms = '0;
      b.info = '0;
      b.sat = 0;
      j = 0;
      found = 0;
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (w.tags[s].field != FLD_DATA) continue;
        m = modulation(w.tags[s]);
        points.deltas(m, int'(w.syms[s].re), int'(w.syms[s].im), d);
        for (int bit_index = 0; bit_index < constellation::bits(m); bit_index++) begin
          value = llr(d[bit_index], nvar, sat);
          b.llr[j*SLOT_W+bit_index*LLR_W+:LLR_W] = LLR_W'(value);
          b.sat += sat;
        end
        b.soft_syms[j*2*SOFT_W+:SOFT_W] = w.syms[s].re;
        b.soft_syms[j*2*SOFT_W+SOFT_W+:SOFT_W] = w.syms[s].im;
        if (!found) b.info.frame_id = w.tags[s].frame_id;
        found = 1;
        if (w.tags[s].eof) begin
          b.info.last = 1;
          b.info.aborted = w.tags[s].aborted;
        end
        j++;
      end
      // the window update follows the llrs, so a closing word keeps the old variance
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (w.tags[s].field == FLD_DATA) begin
          mer_symbol(modulation(w.tags[s]), int'(w.syms[s].re), int'(w.syms[s].im), cycle);
        end
      end
      if (j == 0) return;
      b.info.count = SYM_CNT_W'(j);
      b.info.first = w.beats != 0;
      b.info.beats = w.beats;
      beats.push_back(b);
      beats_made++;
      sats += b.sat;
    endfunction
  endclass

endpackage
