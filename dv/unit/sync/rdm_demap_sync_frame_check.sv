module rdm_demap_sync_frame_check;

  import rdm_pkg::*;
  import rdm_demap_sync_frame_pkg::*;

  localparam int OUT_DELAY = 84;

  logic                         clk;
  logic                         rst_n;
  sync_cfg_t                    cfg;
  frame_cfg_t [            1:0] frame_cfg;
  logic                         bank;
  logic                         in_valid;
  sym_t       [GW_WORD_PTS-1:0] gw_pts;
  sym_t       [TM_WORD_PTS-1:0] tm_pts;
  logic       [     FREQ_W-1:0] in_freq;

  logic                         gw_valid;
  sym_t       [GW_WORD_PTS-1:0] gw_out_pts;
  logic       [     FREQ_W-1:0] gw_freq;
  sym_tag_t   [  WORD_SYMS-1:0] gw_tags;
  logic       [    BEATS_W-1:0] gw_beats;
  sync_stat_t                   gw_stat;
  sync_evt_t                    gw_evt;

  logic                         tm_valid;
  sym_t       [TM_WORD_PTS-1:0] tm_out_pts;
  logic       [     FREQ_W-1:0] tm_freq;
  sym_tag_t   [  WORD_SYMS-1:0] tm_tags;
  logic       [    BEATS_W-1:0] tm_beats;
  sync_stat_t                   tm_stat;
  sync_evt_t                    tm_evt;

  rdm_demap_sync #(
      .WORD_PTS(GW_WORD_PTS)
  ) u_gateway (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_bank     (bank),
      .i_valid    (in_valid),
      .i_pts      (gw_pts),
      .i_freq     (in_freq),
      .o_valid    (gw_valid),
      .o_pts      (gw_out_pts),
      .o_freq     (gw_freq),
      .o_tags     (gw_tags),
      .o_beats    (gw_beats),
      .o_stat     (gw_stat),
      .o_evt      (gw_evt)
  );

  rdm_demap_sync #(
      .WORD_PTS(TM_WORD_PTS)
  ) u_telemetry (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_bank     (bank),
      .i_valid    (in_valid),
      .i_pts      (tm_pts),
      .i_freq     (in_freq),
      .o_valid    (tm_valid),
      .o_pts      (tm_out_pts),
      .o_freq     (tm_freq),
      .o_tags     (tm_tags),
      .o_beats    (tm_beats),
      .o_stat     (tm_stat),
      .o_evt      (tm_evt)
  );

  initial clk = 1'b0;

  initial begin
    rst_n    = 1'b0;
    in_valid = 1'b0;
  end
  always #1 clk = ~clk;

  scenario sc;
  bit      checking;
  int      errors;
  int      out_words;
  int      symbols_checked;
  counts_t seen;
  sym_t    sent            [$][GW_WORD_PTS];

  function automatic string tag_text(sym_tag_t tag);
    return $sformatf(
        "%s sof %0b eof %0b ab %0b id %0d",
        tag.field.name(),
        tag.sof,
        tag.eof,
        tag.aborted,
        tag.frame_id
    );
  endfunction

  // compare one output word with the model
  task automatic check_word(input string build, input sym_tag_t [WORD_SYMS-1:0] tags,
                            input logic [BEATS_W-1:0] beats, input int word);
    for (int s = 0; s < WORD_SYMS; s++) begin
      int       t;
      sym_tag_t want;
      t = word * WORD_SYMS + s;
      if (t >= sc.exp_field.size()) continue;
      want = '{
          field: sc.exp_field[t],
          sof: sc.exp_sof[t],
          eof: sc.exp_eof[t],
          aborted: sc.exp_aborted[t],
          frame_id: FRAME_ID_W'(sc.exp_id[t]),
          bank: sc.exp_field[t] != FLD_NONE && sc.bank
      };
      if (tags[s] !== want) begin
        if (errors < 20) begin
          $display("%s symbol %0d: got %s, expected %s", build, t, tag_text(tags[s]), tag_text(want
                   ));
        end
        errors++;
      end
    end
    if (int'(beats) != (sc.exp_beats.exists(word) ? sc.exp_beats[word] : 0)) begin
      if (errors < 20) begin
        $display("%s word %0d: beats %0d, expected %0d", build, word, beats, sc.exp_beats.exists(
                 word) ? sc.exp_beats[word] : 0);
      end
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (checking && rst_n && gw_valid) begin
      check_word("gateway", gw_tags, gw_beats, out_words);
      for (int p = 0; p < GW_WORD_PTS; p++) begin
        if (gw_out_pts[p] !== sent[out_words][p]) begin
          if (errors < 20) $display("gateway word %0d: point %0d changed", out_words, p);
          errors++;
        end
      end
      if (gw_freq !== FREQ_W'(out_words)) begin
        errors++;
      end
      symbols_checked += WORD_SYMS;
    end
    if (checking && rst_n && tm_valid) begin
      check_word("telemetry", tm_tags, tm_beats, out_words);
      for (int s = 0; s < TM_WORD_PTS; s++) begin
        if (tm_out_pts[s] !== sent[out_words][2*s]) begin
          if (errors < 20) $display("telemetry word %0d: point %0d changed", out_words, s);
          errors++;
        end
      end
    end
    if (rst_n && gw_valid != tm_valid) begin
      $display("builds disagree on valid");
      errors++;
    end
    if (checking && rst_n && gw_valid) begin
      out_words++;
    end
  end

  // the synchronous reset clears the outputs from the second clock of reset on
  logic rst_q = 1'b1;

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n && !rst_q && (gw_valid || tm_valid)) begin
      $display("valid during reset");
      errors++;
    end
  end

  // event counters of the gateway instance
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (checking && rst_n) begin
      seen.frame_ok += int'(gw_evt.frame_ok);
      seen.uw_miss += int'(gw_evt.uw_miss);
      seen.slip += int'(gw_evt.slip);
      seen.slip_drop += int'(gw_evt.slip_drop);
      seen.hdr_fail += int'(gw_evt.hdr_fail);
      seen.hdr_mismatch += int'(gw_evt.hdr_mismatch);
      seen.lock_gain += int'(gw_evt.lock_gain);
      seen.lock_loss += int'(gw_evt.lock_loss);
      if (trace && (gw_evt.frame_ok || gw_evt.hdr_fail || gw_evt.hdr_mismatch || gw_evt.uw_miss
          || gw_evt.slip || gw_evt.lock_gain || gw_evt.lock_loss)) begin
        $display("%0t events ok %b fail %b mismatch %b miss %b slip %b gain %b loss %b", $time,
                 gw_evt.frame_ok, gw_evt.hdr_fail, gw_evt.hdr_mismatch, gw_evt.uw_miss,
                 gw_evt.slip, gw_evt.lock_gain, gw_evt.lock_loss);
      end
      if (gw_evt !== tm_evt) begin
        $display("builds disagree on events");
        errors++;
      end
    end
  end

  task automatic compare(input string name, input int got, input int low, input int high);
    if (got < low || got > high) begin
      $display("%s: %0d events, expected %0d to %0d", name, got, low, high);
      errors++;
    end
  endtask

  logic [15:0] search_thresh;
  logic [15:0] check_thresh;

  task automatic setup(input string test);
    int unsigned seed;
    seed = 0;
    sc = new();
    search_thresh = 16'hc000;
    check_thresh = 16'h8000;
    sc.fmt = '{uw_len: 32, data_len: 200, pilot_en: 1'b0, pilot_code: 0, modulation: 0};
    sc.uw = 64'h3a5c_9e17_d24b_6f80 ^ 64'h0123_4567_89ab_cdef;
    sc.set_snr(15.0);
    case (test)
      "uw16": begin
        sc.fmt.uw_len = 16;
        sc.add_frames(10);
      end
      "uw32_pilots": begin
        sc.fmt   = '{uw_len: 32, data_len: 300, pilot_en: 1'b1, pilot_code: 0, modulation: 0};
        sc.phase = -2.5;
        sc.add_frames(8);
      end
      "uw64_pilots": begin
        sc.fmt   = '{uw_len: 64, data_len: 1000, pilot_en: 1'b1, pilot_code: 3, modulation: 0};
        sc.phase = 0.7;
        sc.add_frames(6);
      end
      "short": begin
        sc.fmt = '{uw_len: 16, data_len: 1, pilot_en: 1'b1, pilot_code: 0, modulation: 0};
        sc.add_frames(30);
      end
      "short64": begin
        sc.fmt = '{uw_len: 64, data_len: 33, pilot_en: 1'b1, pilot_code: 0, modulation: 1};
        sc.add_frames(20);
      end
      "miss": begin
        sc.fmt = '{uw_len: 32, data_len: 200, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        sc.miss_limit = 3;
        sc.add_frames(14);
        sc.specs[3].uw_bad = 1'b1;
        sc.specs[4].uw_bad = 1'b1;
        sc.specs[7].uw_bad = 1'b1;
        sc.specs[8].uw_bad = 1'b1;
        sc.specs[9].uw_bad = 1'b1;
      end
      "miss_limit1": begin
        sc.fmt.uw_len = 48;
        sc.miss_limit = 1;
        sc.add_frames(8);
        sc.specs[3].uw_bad = 1'b1;
      end
      "slip": begin
        sc.fmt = '{uw_len: 32, data_len: 250, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        sc.add_frames(12);
        sc.specs[3].slip = -1;
        sc.specs[7].slip = 1;
      end
      "pilots_p1024": begin
        sc.fmt = '{uw_len: 32, data_len: 2048, pilot_en: 1'b1, pilot_code: 31, modulation: 0};
        sc.add_frames(4);
      end
      "slip_twice": begin
        sc.fmt = '{uw_len: 32, data_len: 250, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        sc.add_frames(12);
        sc.specs[3].slip = -1;
        sc.specs[4].slip = -1;
        sc.specs[7].slip = 1;
        sc.specs[8].slip = 1;
      end
      "slip_miss": begin
        sc.fmt = '{uw_len: 32, data_len: 250, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        sc.miss_limit = 3;
        sc.add_frames(12);
        sc.specs[3].slip   = -1;
        sc.specs[5].uw_bad = 1'b1;
        sc.specs[7].slip   = 1;
        sc.specs[9].uw_bad = 1'b1;
      end
      "header": begin
        sc.fmt.uw_len = 16;
        sc.add_frames(10);
        sc.specs[2].hdr_errors   = 3;
        sc.specs[4].hdr_errors   = 4;
        sc.specs[6].hdr_mismatch = 1'b1;
        sc.specs[7].hdr_errors   = 1;
      end
      "acquire_fail": begin
        sc.fmt = '{uw_len: 64, data_len: 560, pilot_en: 1'b0, pilot_code: 0, modulation: 2};
        sc.add_frames(6);
        sc.specs[0].hdr_errors = 4;
      end
      "noise": begin
        sc.fmt = '{uw_len: 64, data_len: 500, pilot_en: 1'b1, pilot_code: 2, modulation: 0};
        sc.set_snr(6.0);
        search_thresh = 16'h8000;
        check_thresh  = 16'h5000;
        sc.add_frames(10);
      end
      "bank": begin
        sc.fmt.uw_len = 24;
        sc.bank = 1'b1;
        sc.add_frames(6);
      end
      "freq": begin
        sc.fmt   = '{uw_len: 64, data_len: 400, pilot_en: 1'b1, pilot_code: 7, modulation: 3};
        sc.freq  = 0.004;
        sc.phase = 3.0;
        sc.set_snr(12.0);
        sc.add_frames(8);
      end
      "dr9_uw16", "dr9_uw32", "dr9_uw64": begin
        int frames;
        frames = 40;
        void'($value$plusargs("frames=%d", frames));
        sc.fmt = '{uw_len: 16, data_len: 1900, pilot_en: 1'b0, pilot_code: 0, modulation: 0};
        sc.uw  = 64'h0000_0000_0000_eb90;
        if (test == "dr9_uw32") begin
          sc.fmt.uw_len = 32;
          sc.uw = 64'h0000_0000_1acf_fc1d;
        end else if (test == "dr9_uw64") begin
          sc.fmt.uw_len = 64;
          sc.uw = 64'h0347_76c7_2728_95b0;
        end
        if ($test$plusargs("uw_fc1d")) sc.uw = 64'h0000_0000_0000_fc1d;
        search_thresh = 16'h9000;
        check_thresh  = 16'h8000;
        sc.set_snr(10.0);
        sc.late_frame  = 4;
        sc.steady_lead = 1'b1;
        sc.late_sigma  = sc.amp / $sqrt(2.0 * (10.0 ** (1.0 / 10.0)));
        sc.add_frames(4 + frames);
      end
      default: $fatal(1, "unknown frame test %s", test);
    endcase
    void'($value$plusargs("noise_seed=%d", seed));
    sc.build(32'hc0ffee + 32'(test.len()) + seed);
  endtask

  // words of the scenario, with random gaps
  task automatic drive(input int words, input lcg gaps);
    sent.delete();
    for (int w = 0; w < words; w++) begin
      sym_t                   word    [GW_WORD_PTS];
      sym_t [GW_WORD_PTS-1:0] gw_word;
      sym_t [TM_WORD_PTS-1:0] tm_word;
      while (gaps.next() % 4 == 0) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      for (int s = 0; s < WORD_SYMS; s++) begin
        sym_t point;
        sym_t mid;
        point.re       = SYM_W'(sc.re[w*WORD_SYMS+s]);
        point.im       = SYM_W'(sc.im[w*WORD_SYMS+s]);
        mid.re         = SYM_W'(gaps.next() >> 16);
        mid.im         = SYM_W'(gaps.next() >> 16);
        gw_word[2*s]   = point;
        gw_word[2*s+1] = mid;
        tm_word[s]     = point;
        word[2*s]      = point;
        word[2*s+1]    = mid;
      end
      gw_pts <= gw_word;
      tm_pts <= tm_word;
      sent.push_back(word);
      in_freq  <= FREQ_W'(w);
      in_valid <= 1'b1;
      @(posedge clk);
    end
    in_valid <= 1'b0;
  endtask

  task automatic run(input string test, output int result);
    lcg gaps;
    int words;
    errors          = 0;
    out_words       = 0;
    symbols_checked = 0;
    seen            = '{default: 0};
    setup(test);
    gaps = new(32'h1234);

    cfg.search_thresh = search_thresh;
    cfg.check_thresh  = check_thresh;
    cfg.miss_limit    = 4'(sc.miss_limit);
    for (int b = 0; b < 2; b++) begin
      frame_cfg[b].uw_len     = UW_LEN_W'(sc.fmt.uw_len);
      frame_cfg[b].uw         = sc.uw;
      frame_cfg[b].data_len   = DATA_LEN_W'(sc.fmt.data_len);
      frame_cfg[b].pilot_en   = sc.fmt.pilot_en;
      frame_cfg[b].pilot_code = PILOT_CODE_W'(sc.fmt.pilot_code);
      frame_cfg[b].modulation = mod_e'(sc.fmt.modulation);
    end
    bank     = sc.bank;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_freq  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    words = sc.re.size() / WORD_SYMS;

    // an interrupted first pass, reset while words are flowing
    if ($test$plusargs("reset_mid")) begin
      checking = 1'b0;
      drive(words / 2, gaps);
      in_valid <= 1'b1;
      rst_n    <= 1'b0;
      repeat (3) @(posedge clk);
      in_valid <= 1'b0;
      rst_n    <= 1'b1;
      @(posedge clk);
    end

    checking = 1'b1;
    drive(words, gaps);
    repeat (20) @(posedge clk);

    if (out_words != words - OUT_DELAY) begin
      $display("%0d output words, expected %0d", out_words, words - OUT_DELAY);
      errors++;
    end
    compare("frame_ok", seen.frame_ok, sc.counts.frame_ok, sc.counts.frame_ok + sc.ok_spread);
    compare("uw_miss", seen.uw_miss, sc.counts.uw_miss, sc.counts.uw_miss);
    compare("slip", seen.slip, sc.counts.slip, sc.counts.slip);
    compare("slip_drop", seen.slip_drop, sc.counts.slip_drop, sc.counts.slip_drop);
    compare("hdr_fail", seen.hdr_fail, sc.counts.hdr_fail, sc.counts.hdr_fail);
    compare("hdr_mismatch", seen.hdr_mismatch, sc.counts.hdr_mismatch, sc.counts.hdr_mismatch);
    compare("lock_gain", seen.lock_gain, sc.counts.lock_gain, sc.counts.lock_gain);
    compare("lock_loss", seen.lock_loss, sc.counts.lock_loss, sc.counts.lock_loss);
    $display("%s: %0d frames placed, %0d symbols checked, %0d errors", test, sc.placed.size(),
             symbols_checked, errors);
    result = errors;
  endtask

endmodule
