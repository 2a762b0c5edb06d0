module tb_demap;
  import rdm_pkg::*;
  import tb_demap_model_pkg::*;

  localparam int DEMAP_LAT = 17;
  localparam int MER_LAT = 11;
  localparam int NVAR_SAT_LAT = 13;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // run options
  string                                mode = "frames";
  int                                   words_total = 20000;
  int                                   segments = 4;
  int                                   word_rate = 800;
  int                                   snr_db = 10;
  int                                   big_rate = 0;
  int                                   mer_win_opt = -1;
  int                                   nvar_opt = -1;
  int                                   reset_period = 0;
  int                                   data_max = 300;
  int                                   max_cycles = 2000000;
  int                                   seed = 1;
  string                                ring_mode = "random";
  int                                   len_mod8 = -1;
  int                                   mod_opt = -1;

  // dut
  demap_cfg_t                           cfg;
  frame_cfg_t  [                   1:0] frame_cfg;
  logic                                 in_valid;
  sym_t        [         WORD_SYMS-1:0] in_syms;
  sym_tag_t    [         WORD_SYMS-1:0] in_tags;
  logic        [           BEATS_W-1:0] in_beats;
  logic                                 out_valid;
  logic        [   BEAT_LLRS*LLR_W-1:0] out_llr;
  logic        [WORD_SYMS*2*SOFT_W-1:0] out_soft;
  beat_info_t                           out_info;
  demap_stat_t                          stat;
  demap_evt_t                           evt;
  logic                                 tm_valid;
  logic        [   BEAT_LLRS*LLR_W-1:0] tm_llr;
  logic        [WORD_SYMS*2*SOFT_W-1:0] tm_soft;
  beat_info_t                           tm_info;
  demap_stat_t                          tm_stat;
  demap_evt_t                           tm_evt;

  rdm_demap #(
      .HAS_APSK(1'b1)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_valid    (in_valid),
      .i_syms     (in_syms),
      .i_tags     (in_tags),
      .i_beats    (in_beats),
      .o_valid    (out_valid),
      .o_llr      (out_llr),
      .o_soft     (out_soft),
      .o_info     (out_info),
      .o_stat     (stat),
      .o_evt      (evt)
  );

  // telemetry build, without the apsk point sets
  rdm_demap #(
      .HAS_APSK(1'b0)
  ) u_tm (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_valid    (in_valid),
      .i_syms     (in_syms),
      .i_tags     (in_tags),
      .i_beats    (in_beats),
      .o_valid    (tm_valid),
      .o_llr      (tm_llr),
      .o_soft     (tm_soft),
      .o_info     (tm_info),
      .o_stat     (tm_stat),
      .o_evt      (tm_evt)
  );

  demap_model model = new(1'b1);
  demap_model tm_model = new(1'b0);

  // symbol source
  typedef struct {
    sym_t     sym;
    sym_tag_t tag;
  } tagged_t;

  tagged_t symq         [$];
  longint  sym_base = 0;
  int      beats_at     [longint];
  int      frame_id = 0;
  real     sigma;

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom % 1000000) + 1.0) / 1000001.0;
    u2 = real'($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic logic signed [SYM_W-1:0] component(int ideal);
    real v;
    if (big_rate > 0 && int'($urandom % 1000) < big_rate) return SYM_W'($urandom);
    v = real'(ideal) + sigma * gauss();
    if (v > 32767.0) v = 32767.0;
    if (v < -32768.0) v = -32768.0;
    return SYM_W'(int'(v));
  endfunction

  function automatic sym_t point(int re, int im);
    sym_t p;
    p.re = component(re);
    p.im = component(im);
    return p;
  endfunction

  // a random point of the modulation in a bank
  function automatic sym_t data_point(bit bank);
    int m;
    int k;
    int re;
    int im;
    m  = model.mods[bank];
    k  = int'($urandom % (1 << m));
    re = model.points.px[m][k];
    im = model.points.py[m][k];
    return point(($urandom % 2) ? -re : re, ($urandom % 2) ? -im : im);
  endfunction

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  bit frame_bank = 0;
  bit bank_per_symbol = 1;

  function automatic void push(sym_t sym, field_e field, bit sof, bit eof, bit aborted);
    tagged_t t;
    t.tag = '0;
    t.tag.field = field;
    t.tag.sof = sof;
    t.tag.eof = eof;
    t.tag.aborted = aborted;
    t.tag.frame_id = FRAME_ID_W'(frame_id);
    t.tag.bank = bank_per_symbol ? 1'($urandom) : frame_bank;
    t.tag.hdr_known = 1'($urandom);
    t.tag.hdr_bit = 1'($urandom);
    t.sym = (field == FLD_DATA || field == FLD_DROP) ? data_point(t.tag.bank) : sym;
    symq.push_back(t);
  endfunction

  function automatic int qpsk();
    return ($urandom % 2) ? QPSK_AMP : -QPSK_AMP;
  endfunction

  // one frame of the frame format, with the beat count on the word of its first data symbol
  function automatic void make_frame();
    int     uw_len;
    int     data_len;
    int     period;
    bit     pilots;
    bit     dropped;
    bit     aborted;
    longint first_word;
    longint last_word;
    int     words;
    int     gap;

    frame_id = (frame_id + 1) % (1 << FRAME_ID_W);
    bank_per_symbol = 0;
    if ($urandom % 2) frame_bank = !frame_bank;
    gap = ($urandom % 4 == 0 && len_mod8 < 0) ? pick(1, 40) : 0;
    for (int k = 0; k < gap; k++) push(point(qpsk(), qpsk()), FLD_NONE, 0, 0, 0);
    uw_len   = (len_mod8 < 0) ? pick(16, 64) : 36;
    data_len = pick(1, data_max);
    if (len_mod8 >= 0) data_len = 8 * pick(1, data_max / 8) + len_mod8;
    pilots  = (len_mod8 < 0) ? $urandom % 2 : 0;
    period  = 32 * pick(1, 8);
    dropped = ($urandom % 10) == 0;
    aborted = ($urandom % 8) == 0;
    for (int k = 0; k < uw_len; k++) push(point(qpsk(), qpsk()), FLD_UW, k == 0, 0, 0);
    for (int k = 0; k < HDR_SYMS; k++) push(point(qpsk(), qpsk()), FLD_HDR, 0, 0, 0);
    first_word = -1;
    last_word = -1;
    words = 0;
    for (int k = 0; k < data_len; k++) begin
      longint word_index;
      word_index = (sym_base + symq.size()) / WORD_SYMS;
      if (word_index != last_word) words++;
      if (first_word < 0) first_word = word_index;
      last_word = word_index;
      push(point(qpsk(), qpsk()), dropped ? FLD_DROP : FLD_DATA, 0, k == data_len - 1,
           aborted && k == data_len - 1);
      if (pilots && k != data_len - 1 && (k + 1) % period == 0) begin
        for (int p = 0; p < PILOT_SYMS; p++) push(point(QPSK_AMP, QPSK_AMP), FLD_PILOT, 0, 0, 0);
      end
    end
    if (!dropped) beats_at[first_word] = words;
  endfunction

  // words of random fields, at most one eof per word
  function automatic void make_mixed();
    bit eof_used;
    eof_used = 0;
    bank_per_symbol = 1;
    for (int s = 0; s < WORD_SYMS; s++) begin
      field_e f;
      bit eof;
      f   = field_e'($urandom % 6);
      eof = (f == FLD_DATA) && !eof_used && ($urandom % 6 == 0);
      eof_used |= eof;
      frame_id = $urandom % (1 << FRAME_ID_W);
      push(point(qpsk(), qpsk()), f, $urandom % 2, eof, $urandom % 2);
    end
    if ($urandom % 3 == 0) beats_at[(sym_base+symq.size())/WORD_SYMS-1] = pick(1, 1023);
  endfunction

  function automatic word_t next_word();
    word_t  w;
    longint index;
    while (symq.size() < WORD_SYMS) begin
      if (mode == "mixed") make_mixed();
      else make_frame();
    end
    index = sym_base / WORD_SYMS;
    for (int s = 0; s < WORD_SYMS; s++) begin
      tagged_t t;
      t = symq.pop_front();
      w.syms[s] = t.sym;
      w.tags[s] = t.tag;
    end
    sym_base += WORD_SYMS;
    w.beats = beats_at.exists(index) ? BEATS_W'(beats_at[index]) : '0;
    if (beats_at.exists(index)) beats_at.delete(index);
    return w;
  endfunction

  // driver
  longint cycle = 0;
  int     words_sent = 0;
  bit     force_word = 0;

  task automatic drive(bit active);
    word_t w;
    in_valid = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      in_syms[s] = sym_t'($urandom);
      in_tags[s] = sym_tag_t'($urandom);
    end
    in_beats = BEATS_W'($urandom);
    if (!active) return;
    if (!force_word && int'($urandom % 1000) >= word_rate) return;
    force_word = 0;
    w = next_word();
    in_valid = 1'b1;
    in_syms = w.syms;
    in_tags = w.tags;
    in_beats = w.beats;
    words_sent++;
  endtask

  // the model sees each word as the dut samples it
  always @(posedge clk) begin
    word_t w;
    cycle <= cycle + 1;
    if (!rst_n) begin
      model.reset();
      tm_model.reset();
      nvar_sat_due.delete();
    end else begin
      if (in_valid) begin
        w.syms  = in_syms;
        w.tags  = in_tags;
        w.beats = in_beats;
        model.word(w, cycle);
        tm_model.word(w, cycle);
      end
      check_outputs();
    end
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  int beats_seen = 0;
  int windows_seen = 0;
  int sats_seen = 0;
  int nvar_sats_seen = 0;
  int nvar_sat_due[$];

  function automatic void check_outputs();
    check_dut("gateway", model, out_valid, out_llr, out_soft, out_info, stat, evt);
    check_dut("telemetry", tm_model, tm_valid, tm_llr, tm_soft, tm_info, tm_stat, tm_evt);
  endfunction

  function automatic void check_dut(
      string name, demap_model m, logic valid, logic [BEAT_LLRS*LLR_W-1:0] llr,
      logic [WORD_SYMS*2*SOFT_W-1:0] soft_syms, beat_info_t info, demap_stat_t st, demap_evt_t ev);
    beat_t   b;
    window_t w;
    bit      gateway;
    gateway = name == "gateway";
    if (m.beats.size() != 0 && m.beats[0].cycle + DEMAP_LAT < cycle) begin
      $fatal(1, "%s: beat of the word at cycle %0d is missing", name, m.beats[0].cycle);
    end
    if (!valid && ev.llr_sat != '0)
      $fatal(1, "%s: llr_sat without a beat at cycle %0d", name, cycle);
    if (valid) begin
      if (m.beats.size() == 0) $fatal(1, "%s: unexpected beat at cycle %0d", name, cycle);
      b = m.beats.pop_front();
      if (b.cycle + DEMAP_LAT != cycle) begin
        $fatal(1, "%s: beat at cycle %0d, expected %0d", name, cycle, b.cycle + DEMAP_LAT);
      end
      if (llr !== b.llr) $fatal(1, "%s: llr %h, expected %h (cycle %0d)", name, llr, b.llr, cycle);
      if (soft_syms !== b.soft_syms)
        $fatal(1, "%s: soft %h, expected %h", name, soft_syms, b.soft_syms);
      if (info !== b.info) $fatal(1, "%s: info %p, expected %p", name, info, b.info);
      if (int'(ev.llr_sat) != b.sat) begin
        $fatal(1, "%s: llr_sat %0d, expected %0d", name, ev.llr_sat, b.sat);
      end
      if (gateway) begin
        beats_seen++;
        sats_seen += b.sat;
      end
    end
    if (ev.mer_done) begin
      if (m.windows.size() == 0) $fatal(1, "%s: unexpected mer_done at cycle %0d", name, cycle);
      w = m.windows.pop_front();
      if (w.cycle + MER_LAT != cycle) begin
        $fatal(1, "%s: mer_done at cycle %0d, expected %0d", name, cycle, w.cycle + MER_LAT);
      end
      if (longint'(st.mer_sig) != w.mer_sig || longint'(st.mer_err) != w.mer_err) begin
        $fatal(1, "%s: mer sums %0d %0d, expected %0d %0d", name, st.mer_sig, st.mer_err,
               w.mer_sig, w.mer_err);
      end
      if (gateway) begin
        windows_seen++;
        if (w.nvar_sat) nvar_sat_due.push_back(int'(w.cycle + NVAR_SAT_LAT));
      end
    end
    if (gateway) begin
      if (nvar_sat_due.size() != 0 && longint'(nvar_sat_due[0]) < cycle) begin
        $fatal(1, "nvar_sat due at cycle %0d is missing", nvar_sat_due[0]);
      end
      if (ev.nvar_sat) begin
        if (nvar_sat_due.size() == 0 || longint'(nvar_sat_due[0]) != cycle) begin
          $fatal(1, "unexpected nvar_sat at cycle %0d", cycle);
        end
        void'(nvar_sat_due.pop_front());
        nvar_sats_seen++;
      end
    end
  endfunction

  // configuration changes only between segments, while no word flows
  task automatic configure(int segment);
    cfg.mer_win = (mer_win_opt >= 0) ? 5'(mer_win_opt) : 5'(pick(0, 20));
    if (nvar_opt >= 0) begin
      cfg.nvar_override = 1'b1;
      cfg.nvar = 16'(nvar_opt);
    end else if (nvar_opt == -2) begin
      cfg.nvar_override = (segment % 2) == 1;
      case ($urandom % 4)
        0: cfg.nvar = 16'($urandom % 4);
        1: cfg.nvar = 16'hffff - 16'($urandom % 4);
        default: cfg.nvar = 16'($urandom);
      endcase
    end else begin
      cfg.nvar_override = 1'b0;
      cfg.nvar = 16'($urandom);
    end
    case (ring_mode == "random" ? int'($urandom % 4) : (ring_mode == "ends" ? 4 : 5))
      0: begin
        cfg.ring1 = 16'($urandom);
        cfg.ring2 = 16'($urandom);
      end
      1: begin
        cfg.ring1 = 16'(pick('h2000, 'h3400));
        cfg.ring2 = 16'(pick('h4000, 'h5800));
      end
      4: begin
        cfg.ring1 = (segment % 2) ? 16'h7fff : 16'h1000;
        cfg.ring2 = (segment % 4 < 2) ? 16'h7fff : 16'h1000;
        if (segment % 3 == 2) begin
          cfg.ring1 = (segment % 2) ? 16'hffff : 16'h0000;
          cfg.ring2 = 16'h0fff;
        end
      end
      default: begin
        cfg.ring1 = 16'h2900;
        cfg.ring2 = 16'h4500;
      end
    endcase
    frame_cfg = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    if (mod_opt >= 0) frame_cfg[0].modulation = mod_e'(mod_opt);
    if (mod_opt >= 0 && (segment % 2) == 0) frame_cfg[1].modulation = mod_e'(mod_opt);
    foreach (tm_model.mods[b]) begin
      model.mods[b] = int'(frame_cfg[b].modulation);
      tm_model.mods[b] = int'(frame_cfg[b].modulation);
    end
    model.points.build(int'(cfg.ring1), int'(cfg.ring2));
    tm_model.points.build(int'(cfg.ring1), int'(cfg.ring2));
    model.mer_win = int'(cfg.mer_win);
    model.nvar_override = cfg.nvar_override;
    model.nvar_cfg = int'(cfg.nvar);
    tm_model.mer_win = int'(cfg.mer_win);
    tm_model.nvar_override = cfg.nvar_override;
    tm_model.nvar_cfg = int'(cfg.nvar);
  endtask

  task automatic idle(int n);
    repeat (n) begin
      @(negedge clk);
      drive(0);
    end
  endtask

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("words=%d", words_total));
    void'($value$plusargs("segments=%d", segments));
    void'($value$plusargs("rate=%d", word_rate));
    void'($value$plusargs("snr=%d", snr_db));
    void'($value$plusargs("big=%d", big_rate));
    void'($value$plusargs("mer_win=%d", mer_win_opt));
    void'($value$plusargs("nvar=%d", nvar_opt));
    void'($value$plusargs("reset_period=%d", reset_period));
    void'($value$plusargs("data_max=%d", data_max));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rings=%s", ring_mode));
    void'($value$plusargs("len_mod8=%d", len_mod8));
    void'($value$plusargs("mod=%d", mod_opt));
    void'($urandom(seed));
    sigma = 4096.0 / $sqrt(2.0 * $pow(10.0, real'(snr_db) / 10.0));

    configure(0);
    in_valid = 1'b0;
    in_syms  = '0;
    in_tags  = '0;
    in_beats = '0;
    repeat (3) begin
      @(negedge clk);
      drive(1);
    end
    rst_n = 1'b1;
    force_word = 1;

    for (int seg = 0; seg < segments; seg++) begin
      while (words_sent < (seg + 1) * words_total / segments) begin
        @(negedge clk);
        if (reset_period > 0 && int'($urandom % reset_period) == 0) begin
          rst_n = 1'b0;
          repeat (pick(
              1, 3
          )) begin
            drive(1);
            @(negedge clk);
          end
          rst_n = 1'b1;
          force_word = 1;
        end
        drive(1);
      end
      idle(DEMAP_LAT + 8);
      if (int'(stat.nvar) != model.nvar_in_use()) begin
        $fatal(1, "nvar in use %0d, expected %0d", stat.nvar, model.nvar_in_use());
      end
      if (int'(tm_stat.nvar) != tm_model.nvar_in_use()) begin
        $fatal(1, "telemetry nvar in use %0d, expected %0d", tm_stat.nvar, tm_model.nvar_in_use());
      end
      configure(seg + 1);
      idle(4);
    end
    idle(DEMAP_LAT + 8);
    if (model.beats.size() != 0) $fatal(1, "%0d beats never came", model.beats.size());
    if (tm_model.beats.size() != 0) $fatal(1, "%0d beats never came", tm_model.beats.size());
    if (nvar_sat_due.size() != 0) $fatal(1, "%0d nvar_sat pulses never came", nvar_sat_due.size());
    if (model.windows.size() != 0) $fatal(1, "%0d windows never reported", model.windows.size());
    $display("words %0d beats %0d windows %0d saturated llrs %0d nvar saturations %0d", words_sent,
             beats_seen, windows_seen, sats_seen, nvar_sats_seen);
    if (beats_seen == 0) $fatal(1, "no beat checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
