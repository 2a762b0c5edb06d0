module tb_track;
  import rdm_pkg::*;
  import tb_demap_model_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam int DELAY_WORDS = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // run options
  int                          mod_opt = 0;
  int                          frames_total = 12;
  int                          data_len = 1200;
  int                          uw_len = 32;
  int                          pilot_code = -1;
  real                         snr_db = 99.0;
  real                         freq = 0.0;
  real                         phase0 = 0.4;
  int                          step_frame = -1;
  real                         step_deg = 90.0;
  int                          step_at_uw = 0;
  int                          kp_shift = 0;
  int                          ki_shift = 7;
  int                          slip_limit = 4096;
  int                          word_rate = 1000;
  int                          settle = 2;
  real                         mer_min = 40.0;
  int                          reset_frame = -1;
  int                          reset_uw_frame = -1;
  int                          reset_uw_count = 1;
  int                          reset_clocks = 2;
  int                          uw_lost = 0;
  int                          dropout_frame = -1;
  int                          seed = 1;
  int                          verbose = 0;
  int                          off_frame = -1;
  int                          hold_frame = -1;
  int                          expect_slip = -1;
  int                          phase_tol = -1;

  // dut
  track_cfg_t                  cfg;
  frame_cfg_t  [          1:0] frame_cfg;
  demap_cfg_t                  demap_cfg;
  dropout_t                    dropout;
  logic                        in_valid;
  sym_t        [WORD_SYMS-1:0] in_syms;
  sym_tag_t    [WORD_SYMS-1:0] in_tags;
  logic        [  BEATS_W-1:0] in_beats;
  logic                        out_valid;
  sym_t        [WORD_SYMS-1:0] out_syms;
  sym_tag_t    [WORD_SYMS-1:0] out_tags;
  logic        [  BEATS_W-1:0] out_beats;
  logic signed [         15:0] phase;
  track_stat_t                 stat;
  track_evt_t                  evt;

  rdm_carrier_track u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_demap_cfg(demap_cfg),
      .i_dropout  (dropout),
      .i_valid    (in_valid),
      .i_syms     (in_syms),
      .i_tags     (in_tags),
      .i_beats    (in_beats),
      .o_valid    (out_valid),
      .o_syms     (out_syms),
      .o_tags     (out_tags),
      .o_beats    (out_beats),
      .o_phase    (phase),
      .o_stat     (stat),
      .o_evt      (evt)
  );

  // telemetry configuration, identical to the gateway for qpsk and 8psk
  logic                        tm_valid;
  sym_t        [WORD_SYMS-1:0] tm_syms;
  sym_tag_t    [WORD_SYMS-1:0] tm_tags;
  logic        [  BEATS_W-1:0] tm_beats;
  logic signed [         15:0] tm_phase;
  track_stat_t                 tm_stat;
  track_evt_t                  tm_evt;

  rdm_carrier_track #(
      .HAS_APSK(1'b0)
  ) u_tm (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_demap_cfg(demap_cfg),
      .i_dropout  (dropout),
      .i_valid    (in_valid),
      .i_syms     (in_syms),
      .i_tags     (in_tags),
      .i_beats    (in_beats),
      .o_valid    (tm_valid),
      .o_syms     (tm_syms),
      .o_tags     (tm_tags),
      .o_beats    (tm_beats),
      .o_phase    (tm_phase),
      .o_stat     (tm_stat),
      .o_evt      (tm_evt)
  );

  always @(posedge clk) begin
    if (rst_n && mod_opt < 2) begin
      if ({tm_valid, tm_phase, tm_stat, tm_evt} !== {out_valid, phase, stat, evt}) begin
        $fatal(1, "telemetry configuration differs in valid, phase, status or events");
      end
      if (out_valid && {tm_syms, tm_tags, tm_beats} !== {out_syms, out_tags, out_beats}) begin
        $fatal(1, "telemetry configuration differs in its output word");
      end
    end
  end

  // stand-alone slicer against the slicer rules, SLICER_LAT clocks after its input
  sym_t                slice_in;
  mod_e                slice_mod;
  logic         [15:0] slice_ring1;
  logic         [15:0] slice_ring2;
  sym_t                slice_out;
  sym_t                slice_hist           [SLICER_LAT+1];
  mod_e                mod_hist             [SLICER_LAT+1];
  int                  slices_checked = 0;
  constellation        slice_points = new();

  rdm_slicer u_slicer (
      .i_clk  (clk),
      .i_sym  (slice_in),
      .i_mod  (slice_mod),
      .i_ring1(slice_ring1),
      .i_ring2(slice_ring2),
      .o_dec  (slice_out)
  );

  int ring_age = 0;

  always @(posedge clk) begin
    int dr;
    int di;
    if (ring_age > SLICER_LAT + 1) begin
      slice_points.slice(int'(mod_hist[SLICER_LAT-1]), int'(slice_hist[SLICER_LAT-1].re),
                         int'(slice_hist[SLICER_LAT-1].im), dr, di);
      if (int'(slice_out.re) != dr || int'(slice_out.im) != di) begin
        $fatal(1, "slicer gave (%0d, %0d) for (%0d, %0d) mod %0d, expected (%0d, %0d)",
               slice_out.re, slice_out.im, slice_hist[SLICER_LAT-1].re,
               slice_hist[SLICER_LAT-1].im, mod_hist[SLICER_LAT-1], dr, di);
      end
      slices_checked++;
    end
    for (int k = SLICER_LAT; k > 0; k--) begin
      slice_hist[k] = slice_hist[k-1];
      mod_hist[k]   = mod_hist[k-1];
    end
    slice_hist[0] = slice_in;
    mod_hist[0]   = slice_mod;
  end

  // new symbols every clock, new ring ratios now and then
  always @(negedge clk) begin
    int scale;
    scale = 1 << ($urandom % 16);
    slice_in.re = SYM_W'($signed($urandom) % scale);
    slice_in.im = SYM_W'($signed($urandom) % scale);
    if ($urandom % 50 == 0) begin
      slice_in.re = SYM_W'(-32768);
    end
    slice_mod = mod_e'($urandom);
    ring_age++;
    if ($urandom % 500 == 0 || ring_age == 1) begin
      slice_ring1 = ($urandom % 8 == 0) ? 16'($urandom) : 16'('h1000 + $urandom % 'h3000);
      slice_ring2 = ($urandom % 8 == 0) ? 16'($urandom) : 16'('h3000 + $urandom % 'h5000);
      slice_points.build(int'(slice_ring1), int'(slice_ring2));
      ring_age = 1;
    end
  end

  // transmitted stream, one entry per symbol
  typedef struct {
    real      ideal_re;
    real      ideal_im;
    real      chan;
    sym_t     rx;
    sym_tag_t tag;
    int       frame;
  } tx_t;

  typedef struct {
    tx_t                sym[WORD_SYMS];
    logic [BEATS_W-1:0] beats;
    int                 index;
  } tx_word_t;

  constellation points = new();
  tx_t          stream         [$];
  tx_word_t     words          [$];
  tx_word_t     expect_q       [$];
  longint       sym_count = 0;
  real          sigma;

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom % 1000000) + 1.0) / 1000001.0;
    u2 = real'($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // channel phase of symbol n, with the step placed by the run options
  longint step_sym = -1;

  function automatic real channel_phase(longint n);
    real p;
    p = phase0 + 2.0 * PI * freq * real'(n);
    if (step_sym >= 0 && n >= step_sym) p += step_deg * PI / 180.0;
    return p;
  endfunction

  function automatic void emit(real re, real im, field_e field, bit sof, bit eof, int frame);
    tx_t t;
    real p;
    real yr;
    real yi;
    p  = channel_phase(sym_count);
    yr = re * $cos(p) - im * $sin(p) + sigma * gauss();
    yi = re * $sin(p) + im * $cos(p) + sigma * gauss();
    if (yr > 32767.0) yr = 32767.0;
    if (yr < -32768.0) yr = -32768.0;
    if (yi > 32767.0) yi = 32767.0;
    if (yi < -32768.0) yi = -32768.0;
    t.ideal_re = re;
    t.ideal_im = im;
    t.chan = p;
    t.rx.re = SYM_W'($rtoi(yr < 0.0 ? yr - 0.5 : yr + 0.5));
    t.rx.im = SYM_W'($rtoi(yi < 0.0 ? yi - 0.5 : yi + 0.5));
    t.tag = '0;
    t.tag.field = field;
    t.tag.sof = sof;
    t.tag.eof = eof;
    t.tag.frame_id = FRAME_ID_W'(frame);
    t.frame = frame;
    stream.push_back(t);
    sym_count++;
  endfunction

  // pi/2-bpsk symbol k of the frame format
  function automatic void bpsk(int k, bit b, field_e field, bit sof, int frame);
    real a;
    real re;
    real im;
    a  = 4096.0 / $sqrt(2.0) * (b ? -1.0 : 1.0);
    re = a;
    im = a;
    if (k % 2 == 1) begin
      re = -a;
      im = a;
    end
    emit(re, im, field, sof, 0, frame);
  endfunction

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

  function automatic void make_frame(int frame);
    int m;
    int period;
    m = mod_opt;
    if (frame == step_frame) begin
      if (step_at_uw) step_sym = sym_count;
      else step_sym = sym_count + uw_len + 96 + data_len / 2;
    end
    for (int k = 0; k < uw_len; k++) bpsk(k, frame_cfg[0].uw[k], FLD_UW, k == 0, frame);
    for (int k = uw_len; k < uw_len + 96; k++) bpsk(k, 1'($urandom), FLD_HDR, 0, frame);
    period = 32 * (pilot_code + 1);
    for (int k = 0; k < data_len; k++) begin
      int  label;
      real re;
      real im;
      label = int'($urandom % (1 << m));
      re = real'(points.px[m][label]) * (($urandom % 2) ? -1.0 : 1.0);
      im = real'(points.py[m][label]) * (($urandom % 2) ? -1.0 : 1.0);
      emit(re, im, FLD_DATA, 0, k == data_len - 1, frame);
      if (pilot_code >= 0 && k != data_len - 1 && (k + 1) % period == 0) begin
        for (int p = 0; p < 32; p++) begin
          real a;
          a = 4096.0 / $sqrt(2.0);
          case (pilot_q[p])
            0: emit(a, a, FLD_PILOT, 0, 0, frame);
            1: emit(-a, a, FLD_PILOT, 0, 0, frame);
            2: emit(-a, -a, FLD_PILOT, 0, 0, frame);
            default: emit(a, -a, FLD_PILOT, 0, 0, frame);
          endcase
        end
      end
    end
  endfunction

  function automatic void make_words();
    int index;
    bit first_done[int];
    index = 0;
    while (stream.size() % WORD_SYMS != 0) emit(0.0, 0.0, FLD_NONE, 0, 0, -1);
    // flush words that drain the delay line
    repeat ((DELAY_WORDS + 8) * WORD_SYMS) emit(0.0, 0.0, FLD_NONE, 0, 0, -1);
    while (stream.size() != 0) begin
      tx_word_t w;
      w.beats = '0;
      w.index = index++;
      for (int s = 0; s < WORD_SYMS; s++) begin
        w.sym[s] = stream.pop_front();
        if (w.sym[s].tag.field == FLD_DATA && !first_done.exists(w.sym[s].frame)) begin
          first_done[w.sym[s].frame] = 1;
          w.beats = BEATS_W'(1 + w.sym[s].frame);
        end
      end
      words.push_back(w);
    end
  endfunction

  // per-frame error power on data symbols
  real    err_pow         [int];
  real    sig_pow         [int];
  int     aborted         [int];
  int     slips = 0;
  int     slip_aborts = 0;
  int     words_out = 0;
  int     lost_frame      [int];

  longint cycle = 0;
  longint max_cycles = 100000;
  bit     uw_end          [longint];
  real    in_chan         [WORD_SYMS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    if (in_valid) begin
      for (int s = 0; s < WORD_SYMS - 1; s++) begin
        if (in_tags[s].field == FLD_UW && in_tags[s+1].field == FLD_HDR) uw_end[cycle] = 1;
      end
      if (in_tags[WORD_SYMS-1].field == FLD_UW) uw_end[cycle] = 1;
    end
    if (rst_n) begin
      if (evt.slip) begin
        slips++;
        if (!uw_end.exists(cycle - 16)) begin
          $fatal(1, "slip at cycle %0d, 16 cycles after no unique word's end", cycle);
        end
        $display("slip at cycle %0t, uw_error %0d", $time, stat.uw_error);
      end
      if (u_dut.angle_valid && verbose)
        $display("uw at %0t delta %0d anchored %0d", $time, u_dut.uw_delta, u_dut.anchored_r);
      if (evt.slip_abort) slip_aborts++;
      if (out_valid) check_word();
    end
  end

  // unique-word measurement, modelled from the chapter's arithmetic
  localparam int UW_DECIDE_LAT = 16;
  localparam int UW_APPLY_LAT = 17;
  localparam int ATAN_STEP[14] = '{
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

  typedef struct {
    longint cycle;
    int     angle;
    int     j_uw;
    real    chan;
  } uw_pending_t;

  uw_pending_t       uw_pending        [$];
  int                uw_pos = -1;
  longint            uw_re;
  longint            uw_im;
  int                uw_j = 0;
  int                uw_expect = 0;
  int                uw_checked = 0;
  longint            phase_at = -1;
  real               phase_chan;
  int                phase_checked = 0;
  logic        [7:0] sof_lanes = '0;

  function automatic int wrap16(int value);
    return int'(signed'(16'(value)));
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // symbol turned by -a, rounded to 1/1024 turn
  function automatic void derotate(int a, int re, int im, output int re_out, output int im_out);
    int  c;
    int  m;
    real w;
    int  cos_m;
    int  sin_m;
    int  cs;
    int  sn;
    c = ((a + 32) & 'hffff) >> 6;
    m = c % 256;
    w = 2.0 * PI * real'(m) / 1024.0;
    cos_m = $rtoi($floor($cos(w) * 16384.0 + 0.5));
    sin_m = $rtoi($floor($sin(w) * 16384.0 + 0.5));
    case (c >> 8)
      0: begin
        cs = cos_m;
        sn = sin_m;
      end
      1: begin
        cs = -sin_m;
        sn = cos_m;
      end
      2: begin
        cs = -cos_m;
        sn = -sin_m;
      end
      default: begin
        cs = sin_m;
        sn = -cos_m;
      end
    endcase
    re_out = sat16((longint'(re) * cs + longint'(im) * sn + 8192) >>> 14);
    im_out = sat16((longint'(im) * cs - longint'(re) * sn + 8192) >>> 14);
  endfunction

  // vectoring cordic, 2^16 is one turn
  function automatic int uw_angle(longint re, longint im);
    longint x;
    longint y;
    longint x_next;
    int     z;
    x = re;
    y = im;
    z = 0;
    if (re < 0) begin
      x = -re;
      y = -im;
      z = 1 << 17;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + ATAN_STEP[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - ATAN_STEP[i];
      end
      x = x_next;
    end
    return ((z + 2) & 'h3ffff) >> 2;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      uw_pos = -1;
      uw_pending.delete();
      uw_j = 0;
      uw_expect = 0;
      phase_at = -1;
    end else begin
      // sum the known symbols of each unique word
      if (in_valid) begin
        for (int s = 0; s < WORD_SYMS; s++) begin
          frame_cfg_t bank_cfg;
          bank_cfg = frame_cfg[in_tags[s].bank];
          if (in_tags[s].sof) begin
            uw_pos = 0;
            uw_re = 0;
            uw_im = 0;
            sof_lanes[s] = 1'b1;
          end
          if (uw_pos >= 0 && in_tags[s].field == FLD_UW && uw_pos < int'(bank_cfg.uw_len)) begin
            int re;
            int im;
            int sign;
            derotate(int'(phase), int'(in_syms[s].re), int'(in_syms[s].im), re, im);
            sign = bank_cfg.uw[uw_pos] ? -1 : 1;
            if (uw_pos % 2 == 0) begin
              uw_re += sign * re;
              uw_im += sign * im;
            end else begin
              uw_re += sign * im;
              uw_im -= sign * re;
            end
            if (uw_pos == int'(bank_cfg.uw_len) - 1) begin
              uw_pending_t p;
              p.cycle = cycle + UW_DECIDE_LAT;
              p.angle = uw_angle(uw_re, uw_im);
              p.j_uw  = uw_j;
              p.chan  = in_chan[s];
              uw_pending.push_back(p);
            end
          end
          if (uw_pos >= 0) uw_pos++;
        end
      end

      // decision, applied unless frozen or disabled
      if (uw_pending.size() != 0 && uw_pending[0].cycle == cycle) begin
        uw_pending_t p;
        p = uw_pending.pop_front();
        uw_expect = wrap16(p.angle - 8192 - (uw_j - p.j_uw));
        uw_checked++;
        if (cfg.enable && !cfg.hold && !dropout.active) begin
          uw_j = (uw_j + uw_expect) & 'hffff;
          phase_at = cycle + UW_APPLY_LAT - UW_DECIDE_LAT;
          phase_chan = p.chan;
        end
      end
      if (int'(stat.uw_error) != uw_expect) begin
        $fatal(1, "uw_error %0d at cycle %0d, expected %0d", int'(stat.uw_error), cycle, uw_expect);
      end

      // loop phase against the known carrier phase of the unique word
      if (phase_at == cycle) begin
        int expect_phase;
        int error;
        expect_phase = $rtoi($floor(phase_chan / (2.0 * PI) * 65536.0 + 0.5));
        error = wrap16(int'(phase) - expect_phase);
        if (phase_tol >= 0) begin
          if (error > phase_tol || error < -phase_tol) begin
            $fatal(1, "loop phase %0d after the unique word at cycle %0d, carrier %0d", phase,
                   cycle, wrap16(expect_phase));
          end
          phase_checked++;
        end
      end
    end
  end

  // the word that holds the last symbol of a unique word
  function automatic bit ends_uw(tx_word_t w);
    for (int s = 0; s < WORD_SYMS - 1; s++) begin
      if (w.sym[s].tag.field == FLD_UW && w.sym[s+1].tag.field == FLD_HDR) return 1'b1;
    end
    return w.sym[WORD_SYMS-1].tag.field == FLD_UW && words.size() != 0
        && words[0].sym[0].tag.field == FLD_HDR;
  endfunction

  function automatic void check_word();
    tx_word_t w;
    if (expect_q.size() == 0) $fatal(1, "word out with none expected");
    w = expect_q.pop_front();
    if (out_beats !== w.beats) $fatal(1, "beats %0d, expected %0d", out_beats, w.beats);
    for (int s = 0; s < WORD_SYMS; s++) begin
      sym_tag_t t;
      t = out_tags[s];
      if (t.aborted) begin
        if (!t.eof) $fatal(1, "aborted without eof in word %0d", w.index);
        aborted[w.sym[s].frame] = 1;
      end
      t.aborted = 0;
      if (t !== w.sym[s].tag) begin
        $fatal(1, "tag %p, expected %p in word %0d", out_tags[s], w.sym[s].tag, w.index);
      end
      if (w.sym[s].tag.field == FLD_DATA) begin
        real er;
        real ei;
        er = real'(out_syms[s].re) - w.sym[s].ideal_re;
        ei = real'(out_syms[s].im) - w.sym[s].ideal_im;
        if (!err_pow.exists(w.sym[s].frame)) begin
          err_pow[w.sym[s].frame] = 0.0;
          sig_pow[w.sym[s].frame] = 0.0;
        end
        err_pow[w.sym[s].frame] += er * er + ei * ei;
        sig_pow[w.sym[s].frame] += w.sym[s].ideal_re ** 2 + w.sym[s].ideal_im ** 2;
      end
    end
    words_out++;
  endfunction

  initial begin
    int sent;
    void'($value$plusargs("mod=%d", mod_opt));
    void'($value$plusargs("frames=%d", frames_total));
    void'($value$plusargs("data_len=%d", data_len));
    void'($value$plusargs("uw_len=%d", uw_len));
    void'($value$plusargs("pilot_code=%d", pilot_code));
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("freq=%f", freq));
    void'($value$plusargs("phase0=%f", phase0));
    void'($value$plusargs("step_frame=%d", step_frame));
    void'($value$plusargs("step_deg=%f", step_deg));
    void'($value$plusargs("step_at_uw=%d", step_at_uw));
    void'($value$plusargs("kp=%d", kp_shift));
    void'($value$plusargs("ki=%d", ki_shift));
    void'($value$plusargs("slip_limit=%d", slip_limit));
    void'($value$plusargs("rate=%d", word_rate));
    void'($value$plusargs("settle=%d", settle));
    void'($value$plusargs("mer_min=%f", mer_min));
    void'($value$plusargs("reset_frame=%d", reset_frame));
    void'($value$plusargs("reset_uw_frame=%d", reset_uw_frame));
    void'($value$plusargs("reset_uw_count=%d", reset_uw_count));
    void'($value$plusargs("reset_clocks=%d", reset_clocks));
    void'($value$plusargs("dropout_frame=%d", dropout_frame));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("off_frame=%d", off_frame));
    void'($value$plusargs("hold_frame=%d", hold_frame));
    void'($value$plusargs("expect_slip=%d", expect_slip));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("phase_tol=%d", phase_tol));
    void'($urandom(seed));
    sigma = 4096.0 / $sqrt(2.0 * $pow(10.0, snr_db / 10.0));

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.kp_shift = 5'(kp_shift);
    cfg.ki_shift = 5'(ki_shift);
    cfg.slip_limit = 16'(slip_limit);
    demap_cfg = '0;
    demap_cfg.ring1 = 16'h2900;
    demap_cfg.ring2 = 16'h4500;
    points.build(int'(demap_cfg.ring1), int'(demap_cfg.ring2));
    frame_cfg = '0;
    for (int b = 0; b < 2; b++) begin
      frame_cfg[b].uw_len = UW_LEN_W'(uw_len);
      frame_cfg[b].uw = {$urandom, $urandom};
      frame_cfg[b].data_len = DATA_LEN_W'(data_len);
      frame_cfg[b].modulation = mod_e'(mod_opt);
    end
    frame_cfg[1] = frame_cfg[0];
    dropout = '0;

    for (int f = 0; f < frames_total; f++) make_frame(f);
    make_words();

    in_valid = 1'b0;
    in_syms  = '0;
    in_tags  = '0;
    in_beats = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    sent  = 0;
    while (words.size() != 0) begin
      tx_word_t w;
      @(negedge clk);
      in_valid = 1'b0;
      in_syms  = sym_t'($urandom);
      in_tags  = '0;
      dropout  = '0;
      if (int'($urandom % 1000) >= word_rate) continue;
      w = words.pop_front();
      // reset or dropout at the start of the chosen frame
      if (w.sym[0].tag.field == FLD_UW && w.sym[0].tag.sof) begin
        if (int'(w.sym[0].frame) == reset_frame) begin
          rst_n = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
          // words inside at reset are lost, and so is the check of their frames
          foreach (expect_q[i]) lost_frame[expect_q[i].sym[WORD_SYMS-1].frame] = 1;
          lost_frame[w.sym[0].frame] = 1;
          expect_q.delete();
        end
        cfg.enable = int'(w.sym[0].frame) != off_frame;
        cfg.hold   = int'(w.sym[0].frame) == hold_frame;
        if (int'(w.sym[0].frame) == off_frame || int'(w.sym[0].frame) == hold_frame) begin
          lost_frame[w.sym[0].frame] = 1;
        end
        if (int'(w.sym[0].frame) == dropout_frame) begin
          dropout.start  = 1'b1;
          dropout.active = 1'b1;
          @(negedge clk);
          dropout.start = 1'b0;
          repeat (20) @(negedge clk);
          dropout = '0;
          lost_frame[w.sym[0].frame] = 1;
        end
      end
      in_valid = 1'b1;
      for (int s = 0; s < WORD_SYMS; s++) begin
        in_syms[s] = w.sym[s].rx;
        in_tags[s] = w.sym[s].tag;
        in_chan[s] = w.sym[s].chan;
      end
      in_beats = w.beats;
      expect_q.push_back(w);
      sent++;

      // Reset k clocks after the last word of the unique word of frame reset_uw_frame + k,
      // so that resets meet the unique-word sum at each of its stages. The sum and its
      // decision are lost with the frames in flight.
      if (ends_uw(w) && int'(w.sym[0].frame) >= reset_uw_frame
          && int'(w.sym[0].frame) < reset_uw_frame + reset_uw_count) begin
        repeat (int'(w.sym[0].frame) - reset_uw_frame + 1) begin
          @(negedge clk);
          in_valid = 1'b0;
          in_tags  = '0;
        end
        rst_n = 1'b0;
        foreach (expect_q[i]) lost_frame[expect_q[i].sym[WORD_SYMS-1].frame] = 1;
        expect_q.delete();
        uw_lost++;
        repeat (reset_clocks) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (20) @(negedge clk);

    // every word that can leave has left, the rest sit in the delay line
    if (expect_q.size() != DELAY_WORDS) begin
      $fatal(1, "%0d words still expected, the line holds %0d", expect_q.size(), DELAY_WORDS);
    end

    for (int f = 0; f < frames_total; f++) begin
      real mer;
      bit  check;
      if (!err_pow.exists(f)) $fatal(1, "frame %0d never came out", f);
      mer = 10.0 * $log10(sig_pow[f] / (err_pow[f] + 1e-9));
      check = f >= settle && (f != step_frame || step_at_uw) && !lost_frame.exists(f) &&
          !lost_frame.exists(f - 1);
      $display("frame %0d mer %0.2f dB aborted %0d%s", f, mer, aborted.exists(f),
               check ? "" : " (not checked)");
      if (check && mer < mer_min) $fatal(1, "frame %0d mer %0.2f dB below %0.2f", f, mer, mer_min);
      if (aborted.exists(f) && f != step_frame) $fatal(1, "frame %0d aborted without a slip", f);
    end
    if (expect_slip < 0) expect_slip = step_frame >= 0 && !step_at_uw;
    if (expect_slip) begin
      if (slips != 1) $fatal(1, "%0d slips, expected 1", slips);
      if (!step_at_uw && !aborted.exists(step_frame)) begin
        $fatal(1, "frame %0d with the slip not aborted", step_frame);
      end
      if (!step_at_uw && slip_aborts != 1) $fatal(1, "%0d slip aborts, expected 1", slip_aborts);
    end else if (slips != 0) begin
      $fatal(1, "%0d slips, expected none", slips);
    end
    if (slices_checked == 0) $fatal(1, "no slicer decision checked");
    if (uw_checked != frames_total - uw_lost) begin
      $fatal(1, "%0d unique-word decisions checked for %0d frames", uw_checked, frames_total);
    end
    if (phase_tol >= 0 && phase_checked < frames_total - 2) begin
      $fatal(1, "%0d loop phases checked for %0d frames", phase_checked, frames_total);
    end
    $display("unique-word decisions checked %0d, loop phases checked %0d, lanes of sof %b",
             uw_checked, phase_checked, sof_lanes);
    $display("words %0d slips %0d aborts %0d phase %0d freq %0d uw_error %0d slicer checks %0d",
             words_out, slips, slip_aborts, phase, int'(stat.freq), int'(stat.uw_error),
             slices_checked);
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
