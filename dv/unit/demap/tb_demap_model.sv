package tb_demap_model_pkg;
  import rdm_pkg::*;

  localparam int QPSK_AMP = 2896;
  localparam int QPSK_POWER = 2 * QPSK_AMP * QPSK_AMP;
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
  } window_t;

  // reference of the demapper and the mer estimator, written from their specification
  class demap_model;
    int      mer_win;
    bit      nvar_override;
    int      nvar_cfg;

    int      nvar_est;
    int      win_len;
    longint  win_count;
    longint  sum_err;
    longint  sum_sig;
    beat_t   beats         [$];
    window_t windows       [$];
    int      windows_done;
    int      beats_made;
    int      sats;

    function new();
      mer_win = 3;
      nvar_override = 0;
      nvar_cfg = 0;
      windows_done = 0;
      beats_made = 0;
      sats = 0;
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

    static function int recip_entry(int index);
      real mantissa;
      mantissa = 1.0 + (real'(index) + 0.5) / 32.0;
      return int'($floor(32768.0 * $sqrt(2.0) / mantissa + 0.5));
    endfunction

    // llr of one component, and whether it was clamped
    static function int llr(int y, int nvar, output bit sat);
      int v;
      int e;
      int index;
      longint p;
      longint q;
      v = (nvar == 0) ? 1 : nvar;
      e = 0;
      for (int b = 0; b < 16; b++) if (v >= (1 << b)) e = b;
      index = ((v << (15 - e)) >> 10) & 31;
      p = longint'(y) * longint'(recip_entry(index));
      q = (p + (longint'(1) << (10 + e))) >>> (11 + e);
      sat = 0;
      if (q > LLR_LIMIT) begin
        q   = LLR_LIMIT;
        sat = 1;
      end else if (q < -LLR_LIMIT) begin
        q   = -LLR_LIMIT;
        sat = 1;
      end
      check_scale(y, v, int'(q), sat);
      return int'(q);
    endfunction

    // the table llr against the exact 2 sqrt(2) y / N0 in half-nat units; the mantissa
    // intervals are 1/32 wide, so the reciprocal is within 1/64 of exact
    static function void check_scale(int y, int v, int q, bit sat);
      real exact;
      real bound;
      exact = 16.0 * $sqrt(2.0) * real'(y) / real'(v);
      bound = 0.5 + 0.016 * (exact < 0.0 ? -exact : exact) + 0.01;
      if (!sat && ((real'(q) - exact) > bound || (exact - real'(q)) > bound)) begin
        $fatal(1, "llr %0d of component %0d at variance %0d is far from %f", q, y, v, exact);
      end
      if (sat && (exact < 0.0 ? -exact : exact) < 30.0) begin
        $fatal(1, "llr of component %0d at variance %0d clamped, exact %f", y, v, exact);
      end
    endfunction

    static function int clamp_win(int w);
      return (w < 3) ? 3 : (w > 16) ? 16 : w;
    endfunction

    function void mer_symbol(int re, int im, longint cycle);
      int dr;
      int di;
      longint er;
      longint ei;
      if (win_count == 0) win_len = clamp_win(mer_win);
      dr = (re >= 0) ? QPSK_AMP : -QPSK_AMP;
      di = (im >= 0) ? QPSK_AMP : -QPSK_AMP;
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
        w.nvar = ((sum_err >> (win_len + 10)) > 65535) ? 65535 : int'(sum_err >> (win_len + 10));
        windows.push_back(w);
        windows_done++;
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
        value = llr(int'(w.syms[s].re), nvar, sat);
        b.llr[j*SLOT_W+:LLR_W] = LLR_W'(value);
        b.sat += sat;
        value = llr(int'(w.syms[s].im), nvar, sat);
        b.llr[j*SLOT_W+LLR_W+:LLR_W] = LLR_W'(value);
        b.sat += sat;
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
        if (w.tags[s].field == FLD_DATA) mer_symbol(int'(w.syms[s].re), int'(w.syms[s].im), cycle);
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
