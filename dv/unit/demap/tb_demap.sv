module tb_demap;
  import rdm_pkg::*;
  import tb_demap_model_pkg::*;

  localparam int DEMAP_LAT = 15;
  localparam int MER_LAT = 9;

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

  rdm_demap u_dut (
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

  demap_model model = new();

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

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic void push(sym_t sym, field_e field, bit sof, bit eof, bit aborted);
    tagged_t t;
    t.sym = sym;
    t.tag = '0;
    t.tag.field = field;
    t.tag.sof = sof;
    t.tag.eof = eof;
    t.tag.aborted = aborted;
    t.tag.frame_id = FRAME_ID_W'(frame_id);
    t.tag.bank = 1'($urandom);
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
    gap = ($urandom % 4 == 0) ? pick(1, 40) : 0;
    for (int k = 0; k < gap; k++) push(point(qpsk(), qpsk()), FLD_NONE, 0, 0, 0);
    uw_len   = pick(16, 64);
    data_len = pick(1, data_max);
    pilots   = $urandom % 2;
    period   = 32 * pick(1, 8);
    dropped  = ($urandom % 10) == 0;
    aborted  = ($urandom % 8) == 0;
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
    end else begin
      if (in_valid) begin
        w.syms  = in_syms;
        w.tags  = in_tags;
        w.beats = in_beats;
        model.word(w, cycle);
      end
      check_outputs();
    end
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  int beats_seen = 0;
  int windows_seen = 0;
  int sats_seen = 0;

  function automatic void check_outputs();
    beat_t   b;
    window_t w;
    if (model.beats.size() != 0 && model.beats[0].cycle + DEMAP_LAT < cycle) begin
      $fatal(1, "beat of the word at cycle %0d is missing", model.beats[0].cycle);
    end
    if (!out_valid && evt.llr_sat != '0) $fatal(1, "llr_sat without a beat at cycle %0d", cycle);
    if (out_valid) begin
      if (model.beats.size() == 0) $fatal(1, "unexpected beat at cycle %0d", cycle);
      b = model.beats.pop_front();
      if (b.cycle + DEMAP_LAT != cycle) begin
        $fatal(1, "beat at cycle %0d, expected %0d", cycle, b.cycle + DEMAP_LAT);
      end
      if (out_llr !== b.llr) $fatal(1, "llr %h, expected %h (cycle %0d)", out_llr, b.llr, cycle);
      if (out_soft !== b.soft_syms) $fatal(1, "soft %h, expected %h", out_soft, b.soft_syms);
      if (out_info !== b.info) $fatal(1, "info %p, expected %p", out_info, b.info);
      if (int'(evt.llr_sat) != b.sat) $fatal(1, "llr_sat %0d, expected %0d", evt.llr_sat, b.sat);
      beats_seen++;
      sats_seen += b.sat;
    end
    if (evt.mer_done) begin
      if (model.windows.size() == 0) $fatal(1, "unexpected mer_done at cycle %0d", cycle);
      w = model.windows.pop_front();
      if (w.cycle + MER_LAT != cycle) begin
        $fatal(1, "mer_done at cycle %0d, expected %0d", cycle, w.cycle + MER_LAT);
      end
      if (longint'(stat.mer_sig) != w.mer_sig || longint'(stat.mer_err) != w.mer_err) begin
        $fatal(1, "mer sums %0d %0d, expected %0d %0d", stat.mer_sig, stat.mer_err, w.mer_sig,
               w.mer_err);
      end
      windows_seen++;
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
    cfg.ring1 = 16'($urandom);
    cfg.ring2 = 16'($urandom);
    frame_cfg = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    model.mer_win = int'(cfg.mer_win);
    model.nvar_override = cfg.nvar_override;
    model.nvar_cfg = int'(cfg.nvar);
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
    void'($urandom(seed));
    sigma = real'(QPSK_AMP) * 1.41421356 / $sqrt(2.0 * $pow(10.0, real'(snr_db) / 10.0));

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
      configure(seg + 1);
      idle(4);
    end
    idle(DEMAP_LAT + 8);
    if (model.beats.size() != 0) $fatal(1, "%0d beats never came", model.beats.size());
    if (model.windows.size() != 0) $fatal(1, "%0d windows never reported", model.windows.size());
    $display("words %0d beats %0d windows %0d saturated llrs %0d", words_sent, beats_seen,
             windows_seen, sats_seen);
    if (beats_seen == 0) $fatal(1, "no beat checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
