module rdm_demap_sync_frame_check;

  import rdm_pkg::*;
  import rdm_demap_sync_frame_pkg::*;

  localparam int OUT_DELAY = 100;

  logic                         clk;
  logic                         rst_n;
  sync_cfg_t                    cfg;
  frame_cfg_t [            1:0] frame_cfg;
  logic                         bank;
  logic                         in_valid;
  sym_t       [GW_WORD_PTS-1:0] gw_pts;
  sym_t       [TM_WORD_PTS-1:0] tm_pts;
  logic       [     FREQ_W-1:0] in_freq;
  logic       [     STEP_W-1:0] step;
  logic       [  WORD_SYMS-1:0] in_flush;
  dropout_t                     dropout;
  logic                         cut;
  logic                         arm_hold;

  logic                         gw_valid;
  sym_t       [GW_WORD_PTS-1:0] gw_out_pts;
  logic       [     FREQ_W-1:0] gw_freq;
  logic       [     STEP_W-1:0] gw_step;
  sym_tag_t   [  WORD_SYMS-1:0] gw_tags;
  logic       [    BEATS_W-1:0] gw_beats;
  sync_stat_t                   gw_stat;
  sync_evt_t                    gw_evt;
  logic       [           31:0] gw_out_sym;
  logic       [  WORD_SYMS-1:0] gw_out_flush;
  logic                         gw_next_valid;
  logic       [           31:0] gw_next_sym;
  logic       [           13:0] gw_frame_len;
  logic                         gw_arm;
  logic       [           31:0] gw_arm_sym;

  logic                         tm_valid;
  sym_t       [TM_WORD_PTS-1:0] tm_out_pts;
  logic       [     FREQ_W-1:0] tm_freq;
  logic       [     STEP_W-1:0] tm_step;
  sym_tag_t   [  WORD_SYMS-1:0] tm_tags;
  logic       [    BEATS_W-1:0] tm_beats;
  sync_stat_t                   tm_stat;
  sync_evt_t                    tm_evt;
  logic       [           31:0] tm_out_sym;
  logic       [  WORD_SYMS-1:0] tm_out_flush;
  logic                         gw_loud_mark;
  logic                         tm_loud_mark;
  logic                         gw_loss_mark;
  logic                         tm_loss_mark;
  logic                         gw_cut_mark;
  logic                         tm_cut_mark;
  logic                         timing_lock;

  // timing lock falls now and then, so that its marks are compared too
  assign timing_lock = in_freq[7:0] != 8'h00;
  logic                         tm_next_valid;
  logic       [           31:0] tm_next_sym;
  logic       [           13:0] tm_frame_len;
  logic                         tm_arm;
  logic       [           31:0] tm_arm_sym;

  rdm_demap_sync #(
      .WORD_PTS(GW_WORD_PTS)
  ) u_gateway (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_bank     (bank),
      .i_dropout  (dropout),
      .i_cut      (cut),
      .i_arm_hold (arm_hold),
      .i_valid    (in_valid),
      .i_pts      (gw_pts),
      .i_freq     (in_freq),
      .i_step     (step),
      .i_flush    (in_flush),
      .i_loud     (^in_freq[2:0]),
      .i_timing_lock(timing_lock),
      .o_valid    (gw_valid),
      .o_pts      (gw_out_pts),
      .o_freq     (gw_freq),
      .o_step     (gw_step),
      .o_tags     (gw_tags),
      .o_beats    (gw_beats),
      .o_flush    (gw_out_flush),
      .o_loss_mark(gw_loss_mark),
      .o_cut_mark (gw_cut_mark),
      .o_loud_mark(gw_loud_mark),
      .o_out_sym  (gw_out_sym),
      .o_next_valid(gw_next_valid),
      .o_next_sym (gw_next_sym),
      .o_frame_len(gw_frame_len),
      .o_arm      (gw_arm),
      .o_arm_sym  (gw_arm_sym),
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
      .i_dropout  (dropout),
      .i_cut      (cut),
      .i_arm_hold (arm_hold),
      .i_valid    (in_valid),
      .i_pts      (tm_pts),
      .i_freq     (in_freq),
      .i_step     (step),
      .i_flush    (in_flush),
      .i_loud     (^in_freq[2:0]),
      .i_timing_lock(timing_lock),
      .o_valid    (tm_valid),
      .o_pts      (tm_out_pts),
      .o_freq     (tm_freq),
      .o_step     (tm_step),
      .o_tags     (tm_tags),
      .o_beats    (tm_beats),
      .o_flush    (tm_out_flush),
      .o_loss_mark(tm_loss_mark),
      .o_cut_mark (tm_cut_mark),
      .o_loud_mark(tm_loud_mark),
      .o_out_sym  (tm_out_sym),
      .o_next_valid(tm_next_valid),
      .o_next_sym (tm_next_sym),
      .o_frame_len(tm_frame_len),
      .o_arm      (tm_arm),
      .o_arm_sym  (tm_arm_sym),
      .o_stat     (tm_stat),
      .o_evt      (tm_evt)
  );

  // both instances against the synchronizer model
  rdm_tb_sync_check #(
      .WORD_PTS(GW_WORD_PTS),
      .INSTANCE(0),
      .NAME    ("gateway")
  ) u_gateway_model (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_bank     (bank),
      .i_dropout  (dropout),
      .i_cut      (cut),
      .i_arm_hold (arm_hold),
      .i_timing_lock(timing_lock),
      .i_valid    (in_valid),
      .i_pts      (gw_pts),
      .i_flush    (in_flush),
      .i_freq     (in_freq),
      .i_step     (step),
      .i_out_valid(gw_valid),
      .i_out_pts  (gw_out_pts),
      .i_out_freq (gw_freq),
      .i_out_step (gw_step),
      .i_out_tags (gw_tags),
      .i_out_beats(gw_beats),
      .i_out_flush(gw_out_flush),
      .i_out_loss_mark(gw_loss_mark),
      .i_out_cut_mark(gw_cut_mark),
      .i_out_sym  (gw_out_sym),
      .i_next_valid(gw_next_valid),
      .i_next_sym (gw_next_sym),
      .i_frame_len(gw_frame_len),
      .i_arm      (gw_arm),
      .i_arm_sym  (gw_arm_sym),
      .i_stat     (gw_stat),
      .i_w_hat    (u_gateway.u_issue.o_omega),
      .i_header_valid(u_gateway.header_valid),
      .i_header_code(u_gateway.header_code),
      .i_evt      (gw_evt)
  );

  rdm_tb_sync_check #(
      .WORD_PTS(TM_WORD_PTS),
      .INSTANCE(1),
      .NAME    ("telemetry")
  ) u_telemetry_model (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_frame_cfg(frame_cfg),
      .i_bank     (bank),
      .i_dropout  (dropout),
      .i_cut      (cut),
      .i_arm_hold (arm_hold),
      .i_timing_lock(timing_lock),
      .i_valid    (in_valid),
      .i_pts      (tm_pts),
      .i_flush    (in_flush),
      .i_freq     (in_freq),
      .i_step     (step),
      .i_out_valid(tm_valid),
      .i_out_pts  (tm_out_pts),
      .i_out_freq (tm_freq),
      .i_out_step (tm_step),
      .i_out_tags (tm_tags),
      .i_out_beats(tm_beats),
      .i_out_flush(tm_out_flush),
      .i_out_loss_mark(tm_loss_mark),
      .i_out_cut_mark(tm_cut_mark),
      .i_out_sym  (tm_out_sym),
      .i_next_valid(tm_next_valid),
      .i_next_sym (tm_next_sym),
      .i_frame_len(tm_frame_len),
      .i_arm      (tm_arm),
      .i_arm_sym  (tm_arm_sym),
      .i_stat     (tm_stat),
      .i_w_hat    (u_telemetry.u_issue.o_omega),
      .i_header_valid(u_telemetry.header_valid),
      .i_header_code(u_telemetry.header_code),
      .i_evt      (tm_evt)
  );

  function automatic int model_mismatches();
    u_gateway_model.report();
    u_telemetry_model.report();
    return int'(u_gateway_model.mismatches + u_telemetry_model.mismatches);
  endfunction

  initial clk = 1'b0;

  // Idle inputs are set by the process that runs the test, before the test, and not by an
  // initial block of their own. Two processes writing at time 0 run in an order that the
  // simulator chooses, and with -fno-inline the initial block ran after the test had set step.
  task automatic idle();
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_flush = '0;
    step     = '0;
    dropout  = '0;
    cut      = 1'b0;
    arm_hold = 1'b0;
  endtask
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
        "%s sof %0b eof %0b ab %0b id %0d known %0b bit %0b",
        tag.field.name(),
        tag.sof,
        tag.eof,
        tag.aborted,
        tag.frame_id,
        tag.hdr_known,
        tag.hdr_bit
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
      // the frame open at a cut is either trimmed or, when it was not yet
      // decided at the cut, never placed
      if (t == cut_frame_start && cut_frame_mode == 0) begin
        cut_frame_mode = tags[s].sof ? 1 : 2;
      end
      // so are the frames before it whose check had not returned
      foreach (early_start[i]) begin
        if (t == early_start[i] && early_mode[i] == 0) early_mode[i] = tags[s].sof ? 1 : 2;
      end
      if (cut_frame_mode == 2 && t >= cut_frame_start && t < cut_frame_end
          || never_placed(t)) begin
        if (tags[s] !== '0) begin
          if (errors < 20) $display("%s symbol %0d: %s in a frame never placed", build, t,
                                    tag_text(tags[s]));
          errors++;
        end
        continue;
      end
      if (build == "gateway" && t >= cut_frame_start && t < cut_frame_end
          && tags[s].field inside {FLD_DATA, FLD_DROP}) begin
        cut_data_seen++;
      end
      want = '{
          field: sc.exp_field[t],
          sof: sc.exp_sof[t],
          eof: sc.exp_eof[t],
          aborted: sc.exp_aborted[t],
          frame_id: FRAME_ID_W'(sc.exp_id[t]),
          bank: sc.exp_field[t] != FLD_NONE && (flip_sym >= 0 ? t >= flip_sym : sc.bank),
          hdr_known: sc.exp_hdr_known[t],
          hdr_bit: sc.exp_hdr_bit[t]
      };
      if (t == pad_eof && (build == "gateway" || pad_all)) want.aborted = 1'b1;
      if (tags[s] !== want) begin
        if (errors < 20) begin
          $display("%s symbol %0d: got %s, expected %s", build, t, tag_text(tags[s]), tag_text(want
                   ));
        end
        errors++;
      end
    end
    if (cut_frame_mode == 2 && word * WORD_SYMS + WORD_SYMS > cut_frame_start
        || never_placed_beats(word)) begin
      if (beats != '0) begin
        if (errors < 20) $display("%s word %0d: beats %0d in a frame never placed", build, word, beats);
        errors++;
      end
    end else if (int'(beats) != (sc.exp_beats.exists(word) ? sc.exp_beats[word] : 0)) begin
      if (errors < 20) begin
        $display("%s word %0d: beats %0d, expected %0d", build, word, beats, sc.exp_beats.exists(
                 word) ? sc.exp_beats[word] : 0);
      end
      errors++;
    end
  endtask

  // bank flip as the commit sequencer makes it: the chain is held at the
  // target start until the bank input has changed
  int flip_sym;
  int flip_wait;
  bit flip_seen_hold;
  bit flip_start_seen;

  always @(negedge clk) begin
    if (rst_n && flip_sym >= 0 && checking) begin
      if (flip_wait > 0) begin
        flip_wait--;
        if (flip_wait == 1) bank = !bank;
        if (flip_wait == 0) arm_hold = 1'b0;
      end else if (!arm_hold && bank == sc.bank && int'(gw_next_sym) == flip_sym) begin
        if (gw_arm && int'(gw_arm_sym) == flip_sym) begin
          $display("bank flip target armed before the hold");
          errors++;
        end
        arm_hold = 1'b1;
        flip_seen_hold = 1'b1;
        flip_wait = 4;
      end
      if (arm_hold && gw_arm) begin
        $display("frame armed while held");
        errors++;
      end
    end
  end

  // cut tests: words after the cut are zero words and then the stream again
  int cut_word;
  // the dropout starts in the clock after word cut_word, so its cut ends the first flush word
  int cut_late;
  // last symbol of a frame whose equalizer span reaches the padding, in the gateway or in both
  int pad_eof;
  bit pad_all;
  int cut_frame_start;
  int cut_frame_end;
  int cut_frame_mode;
  int cut_data_syms;
  int cut_data_seen;
  // frames that end before the cut but may still wait for their check there
  int early_start[$];
  int early_end[$];
  int early_mode[$];

  function automatic bit never_placed(int t);
    foreach (early_start[i]) begin
      if (early_mode[i] == 2 && t >= early_start[i] && t < early_end[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the word of the first data symbol of a frame never placed carries no beats
  function automatic bit never_placed_beats(int word);
    foreach (early_start[i]) begin
      if (early_mode[i] == 2 && (early_start[i] + sc.fmt.uw_len + HDR_SYMS) / WORD_SYMS == word)
        return 1'b1;
    end
    return 1'b0;
  endfunction
  int flush_words;
  // real symbols at the low end of the first flush word, as a flushed partial word has them
  int partial_real = 0;
  int resumed_sof;
  int resumed_data;

  always @(posedge clk) begin
    if (checking && rst_n && gw_valid && cut_word >= 0 && out_words > cut_word + cut_late) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (out_words <= cut_word + flush_words && gw_tags[s] !== '0) begin
          if (errors < 20) $display("word %0d after the cut: tag %s", out_words, tag_text(gw_tags[s]));
          errors++;
        end
        if (gw_tags[s] !== tm_tags[s]) errors++;
        // after the flush, a bank flip placed by symbol number starts exactly at its frame
        if (flip_sym >= 0 && out_words > cut_word + flush_words) begin
          int t;
          t = WORD_SYMS * nonflush(out_words) + s + partial_real;
          if (gw_tags[s].field != FLD_NONE && gw_tags[s].bank != (t >= flip_sym)) begin
            if (errors < 20) $display("symbol %0d after the cut: bank %0b", t, gw_tags[s].bank);
            errors++;
          end
          if (t == flip_sym && gw_tags[s].sof && gw_tags[s].bank) flip_start_seen = 1'b1;
        end
        if (gw_tags[s].sof) resumed_sof++;
        if (gw_tags[s].field == FLD_DATA) resumed_data++;
      end
    end else if (checking && rst_n && gw_valid) begin
      check_word("gateway", gw_tags, gw_beats, out_words);
      for (int p = 0; p < GW_WORD_PTS; p++) begin
        if (gw_out_pts[p] !== sent[out_words][p]) begin
          if (errors < 20) $display("gateway word %0d: point %0d changed", out_words, p);
          errors++;
        end
      end
      if (gw_freq !== word_freq(out_words)) begin
        errors++;
      end
      symbols_checked += WORD_SYMS;
    end
    // the loud mark of a word, here a function of its frequency tag, leaves with that word
    if (rst_n && ((gw_valid && gw_loud_mark !== ^gw_freq[2:0])
                  || (tm_valid && tm_loud_mark !== ^tm_freq[2:0]))) begin
      if (errors < 20) $display("word %0d: loud mark apart from its word", out_words);
      errors++;
    end
    if (checking && rst_n && tm_valid && !(cut_word >= 0 && out_words > cut_word + cut_late)) begin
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
    // out_words advances only here, after every check of the word, because another
    // clocked process would see it before or after the increment at the scheduler's choice
    check_numbers();
    if (checking && rst_n && gw_valid) begin
      out_words++;
    end
  end

  // Symbol numbers leave out flush symbols: the output word w is preceded by
  // nonflush(w) words of the stream, and every predicted start is a frame start
  // of the stream.
  function automatic int nonflush(int w);
    if (cut_word < 0 || w <= cut_word + 1) return w;
    return (w - flush_words > cut_word + 1) ? w - flush_words : cut_word + 1;
  endfunction

  // the real symbols of the first flush word come before every word after it
  function automatic int partial_before(int w);
    return (cut_word >= 0 && w > cut_word + 1) ? partial_real : 0;
  endfunction

  function automatic logic [WORD_SYMS-1:0] flush_flags(int w);
    if (cut_word < 0 || w <= cut_word || w > cut_word + flush_words) return '0;
    return (w == cut_word + 1) ? '1 << partial_real : '1;
  endfunction

  int sym_errors;

  // symbol numbers, flush flags and predicted starts of the current word
  task automatic check_numbers();
    if (checking && rst_n && gw_valid) begin
      if (gw_out_sym !== 32'(WORD_SYMS * nonflush(out_words) + partial_before(out_words))
          || tm_out_sym !== gw_out_sym) begin
        if (sym_errors < 5) begin
          $display("word %0d: out symbol %0d (telemetry %0d), expected %0d", out_words,
                   gw_out_sym, tm_out_sym,
                   WORD_SYMS * nonflush(out_words) + partial_before(out_words));
        end
        sym_errors++;
        errors++;
      end
      if (gw_out_flush !== flush_flags(out_words) || tm_out_flush !== gw_out_flush) begin
        if (sym_errors < 5) $display("word %0d: flush flags %b", out_words, gw_out_flush);
        sym_errors++;
        errors++;
      end
    end
    if (checking && rst_n && cut_word >= 0 && gw_next_valid) begin
      bit found;
      found = 1'b0;
      foreach (sc.placed[f]) begin
        if (gw_next_sym == 32'(sc.placed[f].start)) found = 1'b1;
        if (sc.placed[f].start >= WORD_SYMS * (cut_word + 1)
            && gw_next_sym == 32'(sc.placed[f].start + partial_real)) begin
          found = 1'b1;
        end
      end
      // the flywheel runs on past the last frame of the stream
      if (int'(gw_next_sym) > sc.placed[$].start
          && (int'(gw_next_sym) - sc.placed[$].start - partial_real) % frame_length(sc.fmt) == 0) begin
        found = 1'b1;
      end
      if (!found || tm_next_sym !== gw_next_sym) begin
        if (sym_errors < 5) $display("next start %0d is no frame start", gw_next_sym);
        sym_errors++;
        errors++;
      end
    end
  endtask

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

  // searches that found a frame, and a header failure seen in the acquisition
  // of the second one
  sync_state_e last_state;
  int          found;
  bit          fail_in_second;

  // flywheel decisions in a clock in which w_hat takes a new value
  int          refine_decided;

  always @(posedge clk) begin
    if (checking && rst_n && u_gateway.decide && !u_gateway.decide_info.search
        && (u_gateway.u_issue.i_atan_valid
            && u_gateway.u_issue.search_omega != u_gateway.u_issue.o_omega
            || u_gateway.u_issue.i_refine_valid
            && u_gateway.u_issue.i_refine_omega != u_gateway.u_issue.o_omega)) begin
      refine_decided++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_state <= SYNC_SEARCH;
    end else if (checking) begin
      last_state <= gw_stat.state;
      if (last_state == SYNC_SEARCH && gw_stat.state == SYNC_ACQUIRE) found++;
      if (gw_evt.hdr_fail && found == 2 && last_state == SYNC_ACQUIRE) fail_in_second = 1'b1;
      if (trace && gw_stat.state != last_state) $display("%0t state %s", $time,
                                                         gw_stat.state.name());
    end
  end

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
      seen.cut += int'(gw_evt.cut);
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

  // derotator steps of the freq_step run: symbol offset in its frame and turns per symbol
  localparam int STEP_OFFSETS[6] = '{80, 16, 300, 40, 120, 64};
  localparam real STEP_FREQS[6] = '{0.006, 0.0105, 0.0125, 0.0117, 0.0121, 0.0119};

  task automatic setup(input string test);
    int unsigned seed;
    seed = 0;
    sc = new();
    void'($value$plusargs("amp=%f", sc.amp));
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
      // pilots with unique words between the power-of-two lengths
      "uw24_pilots": begin
        sc.fmt   = '{uw_len: 24, data_len: 300, pilot_en: 1'b1, pilot_code: 0, modulation: 0};
        sc.phase = 1.2;
        sc.add_frames(8);
      end
      "uw48_pilots": begin
        sc.fmt   = '{uw_len: 48, data_len: 700, pilot_en: 1'b1, pilot_code: 2, modulation: 0};
        sc.phase = -0.4;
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
      // The frame after the found one slips while the found frame's header is still
      // outstanding, so the slip is decided in the acquire state.
      "slip_acquire": begin
        int data_len;
        data_len = 40;
        void'($value$plusargs("data_len=%d", data_len));
        sc.fmt = '{uw_len: 32, data_len: data_len, pilot_en: 1'b0, pilot_code: 0, modulation: 0};
        sc.add_frames(16);
        sc.specs[1].slip = 1;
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
        sc.specs[6].hdr_mismatch = 1;
        sc.specs[8].hdr_mismatch = 2;
        sc.specs[7].hdr_errors   = 1;
      end
      // the found frame's header fails only after the next search decision,
      // which the acquisition then cancels before its header is loaded
      "cancel_pending": begin
        int data_len;
        data_len = 160;
        void'($value$plusargs("data_len=%d", data_len));
        sc.fmt = '{uw_len: 32, data_len: data_len, pilot_en: 1'b0, pilot_code: 0, modulation: 0};
        sc.miss_limit = 1;
        sc.add_frames(8);
        sc.specs[0].hdr_errors = 4;
        sc.specs[0].hdr_late = 1'b1;
        sc.specs[1].uw_bad = 1'b1;
      end
      // The found frame's header fails while its first prediction is in its window and the
      // second waits in the check engine, and the search then finds the first prediction
      // (stop_pending) or a frame 24 symbols after it (stop_active).
      "stop_pending", "stop_active": begin
        sc.fmt = '{uw_len: 32, data_len: 508, pilot_en: 1'b0, pilot_code: 0, modulation: 0};
        sc.add_frames(8);
        sc.specs[0].hdr_errors = 4;
        if (test == "stop_active") begin
          sc.fmt.data_len = 492;
          sc.specs[0].stretch = 24;
        end
      end
      // Three unique words without signal or noise in lock, the input still valid. The
      // fade ends in the header of the third, before the search resumes, because a window
      // that holds a single product after silence passes the search.
      // Without pilots, QPSK and pilot code 0 the all-zero header information matches
      // the configuration, so only the missing header energy can reject the silent frames.
      "fade", "fade_plain": begin
        sc.fmt = '{uw_len: 32, data_len: 200, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        if (test == "fade_plain") begin
          sc.fmt.pilot_en   = 1'b0;
          sc.fmt.pilot_code = 0;
        end
        sc.add_frames(12);
        sc.specs[4].quiet = frame_length(sc.fmt);
        sc.specs[5].quiet = frame_length(sc.fmt);
        sc.specs[6].quiet = sc.fmt.uw_len + 8;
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
      // the derotator steps as an fll would, in the unique word, the header and the data
      "freq_step": begin
        int length;
        sc.fmt  = '{uw_len: 32, data_len: 300, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        sc.freq = 0.012;
        sc.set_snr(12.0);
        sc.add_frames(10);
        length = frame_length(sc.fmt);
        foreach (STEP_FREQS[i]) begin
          int at;
          at = sc.lead_in + (i + 1) * length + STEP_OFFSETS[i];
          sc.step_at.push_back(at - at % WORD_SYMS);
          sc.step_freq.push_back(STEP_FREQS[i]);
        end
      end
      "freq": begin
        sc.fmt   = '{uw_len: 64, data_len: 400, pilot_en: 1'b1, pilot_code: 7, modulation: 3};
        sc.freq  = 0.004;
        sc.phase = 3.0;
        sc.set_snr(12.0);
        sc.add_frames(8);
      end
      // Frames about as long as the latency from a header to the check of the next frame, so
      // that w_hat changes now and then in the clock in which a flywheel frame is decided.
      "refine_decide": begin
        int frames;
        int data_len;
        frames = 40;
        data_len = 495;
        void'($value$plusargs("frames=%d", frames));
        void'($value$plusargs("data_len=%d", data_len));
        sc.fmt  = '{uw_len: 32, data_len: data_len, pilot_en: 1'b0, pilot_code: 0, modulation: 0};
        sc.freq = 0.004;
        sc.set_snr(12.0);
        sc.add_frames(frames);
      end
      // the first prediction after the search is checked at 1% of the symbol rate
      "freq_1pct": begin
        sc.fmt   = '{uw_len: 64, data_len: 400, pilot_en: 1'b1, pilot_code: 7, modulation: 0};
        sc.freq  = 0.01;
        sc.phase = 1.0;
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
        // at 1 dB the coherent check may miss a unique word, and the frame is still placed
        sc.miss_spread = 1 + frames / 100;
        sc.add_frames(4 + frames);
      end
      "bank_flip": begin
        sc.fmt = '{uw_len: 32, data_len: 250, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        sc.add_frames(12);
      end
      // frames of 114 symbols, shorter than the check latency
      "dropout_short": begin
        sc.fmt = '{uw_len: 16, data_len: 2, pilot_en: 1'b0, pilot_code: 0, modulation: 1};
        sc.add_frames(16);
      end
      "dropout_uw", "dropout_hdr", "dropout_data", "dropout_pilot", "cut_data", "dropout_flip": begin
        sc.fmt = '{uw_len: 32, data_len: 300, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        sc.add_frames(12);
      end
      // the dropout of dropout_data with a partial first flush word, and a cut without
      // flush words right after a unique word
      "dropout_partial", "cut_uw", "cut_pilot_end", "cut_pilot_after", "dropout_pad_end",
          "dropout_pad_near", "dropout_pad_clear": begin
        sc.fmt = '{uw_len: 32, data_len: 300, pilot_en: 1'b1, pilot_code: 1, modulation: 0};
        sc.add_frames(12);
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
      in_freq  <= word_freq(w);
      in_valid <= 1'b1;
      @(posedge clk);
    end
    in_valid <= 1'b0;
  endtask

  // half-symbol step of the timing loop in the frequency test, 1.6 samples
  localparam real HALF_STEP = 1.6;

  // derotator frequency of a word, per sample in 2^-32 cycle, or the word
  // number where the scenario has no steps
  function automatic logic [FREQ_W-1:0] word_freq(int w);
    real per_sample;
    if (sc.step_at.size() == 0) return FREQ_W'(w);
    per_sample = sc.applied(w * WORD_SYMS) / (2.0 * HALF_STEP);
    return FREQ_W'($rtoi($floor(per_sample * 4294967296.0 + 0.5)));
  endfunction

  // the stream up to and including word last, then flush zero words with the
  // cut in the clock of word last, then the rest of the stream
  task automatic drive_cut(input int words, input int last, input int zeros, input bit is_dropout,
                           input bit late, input lcg gaps);
    sent.delete();
    for (int w = 0; w < words + zeros; w++) begin
      sym_t                   word    [GW_WORD_PTS];
      sym_t [GW_WORD_PTS-1:0] gw_word;
      sym_t [TM_WORD_PTS-1:0] tm_word;
      int                     src;
      if (late && w == last + 1) begin
        in_valid       <= 1'b0;
        dropout.start  <= 1'b1;
        dropout.active <= 1'b1;
        @(posedge clk);
      end
      while (w <= last && gaps.next() % 4 == 0) begin
        in_valid <= 1'b0;
        dropout  <= '0;
        cut      <= 1'b0;
        @(posedge clk);
      end
      src = (w <= last) ? w : w - zeros;
      for (int s = 0; s < WORD_SYMS; s++) begin
        sym_t point;
        sym_t mid;
        point = '0;
        mid   = '0;
        if (w <= last || w > last + zeros) begin
          point.re = SYM_W'(sc.re[src*WORD_SYMS+s]);
          point.im = SYM_W'(sc.im[src*WORD_SYMS+s]);
          mid.re   = SYM_W'(gaps.next() >> 16);
          mid.im   = SYM_W'(gaps.next() >> 16);
        end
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
      in_flush <= (w > last && w <= last + zeros) ? ((w == last + 1) ? '1 << partial_real : '1) : '0;
      if (is_dropout) begin
        dropout.start  <= w == last && !late;
        dropout.active <= w >= last + int'(late) && w < last + 4;
      end else begin
        cut <= w == last;
      end
      @(posedge clk);
    end
    in_valid <= 1'b0;
    in_flush <= '0;
    dropout  <= '0;
    cut      <= 1'b0;
  endtask

  localparam int UNDECIDED_SPAN = 300;

  // expected tags up to the cut: the frame open at the cut ends there, aborted
  task automatic expect_cut(input int cut_sym);
    int k;
    int q;
    int last;
    int hdr_end;
    k = -1;
    foreach (sc.placed[f]) begin
      if (sc.placed[f].start < cut_sym) k = f;
    end
    if (k < 0 || cut_sym - sc.placed[k].start >= frame_length(sc.fmt)) begin
      $fatal(1, "cut test: no frame open at the cut");
    end
    q = cut_sym - 1 - sc.placed[k].start;
    cut_frame_start = sc.placed[k].start;
    cut_frame_end = cut_sym;
    cut_frame_mode = 0;
    // a check returns about 200 symbols after its unique word
    for (int f = 0; f < k; f++) begin
      if (sc.placed[f].start + sc.fmt.uw_len + UNDECIDED_SPAN > cut_sym) begin
        early_start.push_back(sc.placed[f].start);
        early_end.push_back(sc.placed[f+1].start);
        early_mode.push_back(0);
      end
    end
    // the pilot block that the cut leaves unfinished leaves the frame, which ends before it
    last = cut_sym - 1;
    while (last >= sc.placed[k].start && sc.exp_field[last] == FLD_PILOT) begin
      sc.exp_field[last] = FLD_NONE;
      sc.exp_id[last] = 0;
      last--;
    end
    sc.exp_eof[last] = 1'b1;
    sc.exp_aborted[last] = 1'b1;
    cut_data_syms = 0;
    for (int t = sc.placed[k].start; t <= last; t++) begin
      cut_data_syms += int'(layout(sc.fmt, t - sc.placed[k].start) == FLD_DATA);
    end
    hdr_end = sc.placed[k].start + sc.fmt.uw_len + HDR_SYMS;
    if (hdr_end > cut_sym) begin
      for (int t = sc.placed[k].start; t < cut_sym; t++) begin
        sc.exp_hdr_known[t] = 1'b0;
        sc.exp_hdr_bit[t]   = 1'b0;
      end
    end
    $display("cut at symbol %0d, frame %0d index %0d", cut_sym, k, q + 1);
  endtask

  // False search peaks on QPSK data without frames at Es/N0 1 dB, with the
  // reset thresholds. The limit is one peak in PEAK_SPACING searched words.
  localparam int PEAK_WORDS = 30000;
  localparam int PEAK_SPACING = 500;
  localparam int PEAK_FILL = 120;

  bit          peak_run;
  int          peak_words;
  int          peak_searched;
  int          peak_found;
  sync_state_e peak_state;

  always @(posedge clk) begin
    if (peak_run && rst_n) begin
      if (peak_state == SYNC_SEARCH && gw_stat.state == SYNC_ACQUIRE) peak_found++;
      if (in_valid && peak_words >= PEAK_FILL && gw_stat.state == SYNC_SEARCH) peak_searched++;
      if (gw_stat.state != tm_stat.state) begin
        $display("builds disagree on the state");
        errors++;
      end
      peak_state <= gw_stat.state;
    end
  end

  function automatic int rail(real value);
    if (value > 32767.0) return 32767;
    if (value < -32767.0) return -32767;
    return $rtoi(value);
  endfunction

  // At a low search threshold several candidates of a word pass, and only the model's
  // choice among them is checked, not the rate of peaks.
  bit low_threshold = 1'b0;

  task automatic false_peaks(input int uw_len, output int result);
    lcg                  rng;
    real                 sigma;
    rdm_regs_pkg::word_t thresh;
    rdm_regs_pkg::word_t control;
    int                  search;
    thresh  = rdm_regs_pkg::cfg_reset(rdm_regs_pkg::R_SYNC_THRESH);
    control = rdm_regs_pkg::cfg_reset(rdm_regs_pkg::R_SYNC_CTRL);
    if ($value$plusargs("search_thresh=%h", search)) thresh[15:0] = 16'(search);
    errors = 0;
    cfg.search_thresh = thresh[15:0];
    cfg.check_thresh = thresh[31:16];
    cfg.miss_limit = control[3:0];
    for (int b = 0; b < 2; b++) begin
      frame_cfg[b].uw_len     = UW_LEN_W'(uw_len);
      frame_cfg[b].uw         = 64'h0347_76c7_2728_95b0;
      frame_cfg[b].data_len   = DATA_LEN_W'(1900);
      frame_cfg[b].pilot_en   = 1'b0;
      frame_cfg[b].pilot_code = '0;
      frame_cfg[b].modulation = mod_e'(0);
    end
    bank     = 1'b0;
    step     = '0;
    checking = 1'b0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_freq  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    rng = new(32'h5eed_0000 + 32'(uw_len));
    sigma = 8192.0 / $sqrt(2.0 * (10.0 ** (1.0 / 10.0)));
    peak_state    = SYNC_SEARCH;
    peak_found    = 0;
    peak_searched = 0;
    peak_run      = 1'b1;
    for (peak_words = 0; peak_words < PEAK_WORDS; peak_words++) begin
      sym_t [GW_WORD_PTS-1:0] gw_word;
      sym_t [TM_WORD_PTS-1:0] tm_word;
      for (int s = 0; s < WORD_SYMS; s++) begin
        int unsigned bits;
        sym_t        point;
        bits = rng.next() >> 30;
        point.re = SYM_W'(rail((bits[0] ? -5792.6 : 5792.6) + sigma * rng.gauss()));
        point.im = SYM_W'(rail((bits[1] ? -5792.6 : 5792.6) + sigma * rng.gauss()));
        gw_word[2*s] = point;
        gw_word[2*s+1] = '0;
        tm_word[s] = point;
      end
      gw_pts   <= gw_word;
      tm_pts   <= tm_word;
      in_freq  <= FREQ_W'(peak_words);
      in_valid <= 1'b1;
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (4) @(posedge clk);
    peak_run = 1'b0;

    $display("false peaks: unique word %0d, search_thresh 0x%04h, %0d peaks in %0d searched words (%.2e per word)",
             uw_len, thresh[15:0], peak_found, peak_searched,
             real'(peak_found) / real'(peak_searched));
    if (low_threshold) begin
      if (peak_found < 20) begin
        $display("only %0d search hits at the low threshold", peak_found);
        errors++;
      end
    end else if (peak_searched < PEAK_WORDS / 2) begin
      $display("only %0d of %0d words were searched", peak_searched, PEAK_WORDS);
      errors++;
    end
    if (!low_threshold && peak_found * PEAK_SPACING > peak_searched) begin
      $display("more than one false peak in %0d searched words", PEAK_SPACING);
      errors++;
    end
    errors += model_mismatches();
    result = errors;
  endtask

  // Frames that go away or move in lock, at the reset values of SYNC_THRESH and SYNC_CTRL.
  // The tags in between are not defined, so only the events after the change, the
  // recovery and the model are checked.
  localparam int LOST_FRAMES = 36;
  localparam int LOST_AT = 6;

  bit          lost_run;
  counts_t     lost_seen;
  int          lost_ok_locked;
  bit          lost_flip;
  int          lost_flip_wait;

  // bank 1 from the next armed frame on, as the commit sequencer flips it
  always @(negedge clk) begin
    if (rst_n && lost_flip) begin
      if (lost_flip_wait > 0) begin
        lost_flip_wait--;
        if (lost_flip_wait == 1) bank = 1'b1;
        if (lost_flip_wait == 0) begin
          arm_hold  = 1'b0;
          lost_flip = 1'b0;
        end
      end else if (gw_next_valid && !gw_arm) begin
        arm_hold = 1'b1;
        lost_flip_wait = 4;
      end
    end
  end

  always @(posedge clk) begin
    if (lost_run && rst_n) begin
      lost_seen.uw_miss += int'(gw_evt.uw_miss);
      lost_seen.slip += int'(gw_evt.slip);
      lost_seen.hdr_fail += int'(gw_evt.hdr_fail || gw_evt.hdr_mismatch);
      lost_seen.lock_gain += int'(gw_evt.lock_gain);
      lost_seen.lock_loss += int'(gw_evt.lock_loss);
      if (gw_evt.lock_gain) lost_ok_locked = 0;
      if (gw_evt.frame_ok && lost_seen.lock_loss != 0) lost_ok_locked++;
      if (gw_evt !== tm_evt || gw_stat.state != tm_stat.state) begin
        $display("builds disagree on events or state");
        errors++;
      end
    end
  end

  task automatic lost(input string test, output int result);
    lcg                  rng;
    lcg                  gaps;
    scenario             next;
    rdm_regs_pkg::word_t thresh;
    rdm_regs_pkg::word_t control;
    int                  words;
    int                  event_sym;
    int                  switch_word;
    frame_cfg_t          next_cfg;

    errors = 0;
    checking = 1'b0;
    sc = new();
    sc.fmt = '{uw_len: 32, data_len: 286, pilot_en: 1'b0, pilot_code: 0, modulation: 0};
    sc.uw = 64'h0000_0000_1acf_fc1d;
    // a 16-symbol window of noise rarely fails the check at one of its three offsets
    if (test == "lost_fade") begin
      sc.fmt.uw_len = 16;
      sc.uw = 64'h0000_0000_0000_eb90;
    end
    sc.set_snr(25.0);
    sc.add_frames(LOST_FRAMES);
    sc.build(32'h1057 + 32'(test.len()));
    rng = new(32'h0fad_e000 + 32'(test.len()));
    event_sym = sc.gen_start[LOST_AT];
    switch_word = -1;

    case (test)
      // noise of the signal's power for six frames, and the frames back three symbols early
      "lost_fade": begin
        int fade_end;
        real sigma;
        fade_end = sc.gen_start[LOST_AT+6];
        sigma = sc.amp / $sqrt(2.0);
        for (int t = event_sym; t < fade_end; t++) begin
          sc.re[t] = rail(sigma * rng.gauss());
          sc.im[t] = rail(sigma * rng.gauss());
        end
        repeat (3) begin
          sc.re.delete(fade_end);
          sc.im.delete(fade_end);
        end
      end
      // a frame 49 symbols short, so that every later target lies in a header
      "lost_late": begin
        repeat (49) begin
          sc.re.delete(event_sym + 200);
          sc.im.delete(event_sym + 200);
        end
      end
      // a new data length taken by the synchronizer 2.5 frames before the channel
      "lost_format": begin
        next = new();
        next.fmt = sc.fmt;
        next.fmt.data_len = 519;
        next.uw = sc.uw;
        next.lead_in = 0;
        next.set_snr(25.0);
        next.add_frames(LOST_FRAMES - LOST_AT);
        next.build(32'h10f0);
        sc.re = sc.re[0:event_sym-1];
        sc.im = sc.im[0:event_sym-1];
        foreach (next.re[i]) begin
          sc.re.push_back(next.re[i]);
          sc.im.push_back(next.im[i]);
        end
        switch_word = (event_sym - (5 * frame_length(sc.fmt)) / 2) / WORD_SYMS;
        next_cfg = '{
            uw_len: UW_LEN_W'(next.fmt.uw_len),
            uw: next.uw,
            data_len: DATA_LEN_W'(next.fmt.data_len),
            pilot_en: next.fmt.pilot_en,
            pilot_code: PILOT_CODE_W'(next.fmt.pilot_code),
            modulation: mod_e'(next.fmt.modulation)
        };
      end
      default: $fatal(1, "unknown lost test %s", test);
    endcase

    thresh  = rdm_regs_pkg::cfg_reset(rdm_regs_pkg::R_SYNC_THRESH);
    control = rdm_regs_pkg::cfg_reset(rdm_regs_pkg::R_SYNC_CTRL);
    cfg.search_thresh = thresh[15:0];
    cfg.check_thresh  = thresh[31:16];
    cfg.miss_limit    = control[3:0];
    for (int b = 0; b < 2; b++) begin
      frame_cfg[b].uw_len     = UW_LEN_W'(sc.fmt.uw_len);
      frame_cfg[b].uw         = sc.uw;
      frame_cfg[b].data_len   = DATA_LEN_W'(sc.fmt.data_len);
      frame_cfg[b].pilot_en   = sc.fmt.pilot_en;
      frame_cfg[b].pilot_code = PILOT_CODE_W'(sc.fmt.pilot_code);
      frame_cfg[b].modulation = mod_e'(sc.fmt.modulation);
    end
    if (switch_word >= 0) frame_cfg[1] = next_cfg;
    bank     = 1'b0;
    step     = '0;
    lost_flip = 1'b0;
    lost_flip_wait = 0;
    arm_hold = 1'b0;
    in_flush = '0;
    dropout  = '0;
    cut      = 1'b0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_freq  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    lost_seen = '{default: 0};
    lost_ok_locked = 0;
    lost_run = 1'b0;
    gaps = new(32'h4321);
    words = sc.re.size() / WORD_SYMS;
    for (int w = 0; w < words; w++) begin
      sym_t [GW_WORD_PTS-1:0] gw_word;
      sym_t [TM_WORD_PTS-1:0] tm_word;
      while (gaps.next() % 4 == 0) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      for (int s = 0; s < WORD_SYMS; s++) begin
        sym_t point;
        point.re = SYM_W'(sc.re[w*WORD_SYMS+s]);
        point.im = SYM_W'(sc.im[w*WORD_SYMS+s]);
        gw_word[2*s] = point;
        gw_word[2*s+1] = '0;
        tm_word[s] = point;
      end
      if (w == switch_word) lost_flip = 1'b1;
      if (w == event_sym / WORD_SYMS) begin
        if (gw_stat.state != SYNC_LOCK) begin
          $display("%s: no frame lock before the change", test);
          errors++;
        end
        lost_run = 1'b1;
      end
      gw_pts   <= gw_word;
      tm_pts   <= tm_word;
      in_freq  <= FREQ_W'(w);
      in_valid <= 1'b1;
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (20) @(posedge clk);
    lost_run = 1'b0;

    $display("%s: after the change %0d lock losses, %0d header failures, %0d unique-word misses, %0d slips, %0d lock gains, %0d frames accepted in the last lock",
             test, lost_seen.lock_loss, lost_seen.hdr_fail, lost_seen.uw_miss, lost_seen.slip,
             lost_seen.lock_gain, lost_ok_locked);
    if (lost_seen.lock_loss == 0 || lost_seen.lock_gain == 0 || lost_ok_locked < 3
        || gw_stat.state != SYNC_LOCK) begin
      $display("%s: frame lock not given up and found again", test);
      errors++;
    end
    errors += model_mismatches();
    result = errors;
  endtask

  // Frames lost in lock, a false acquisition 122 symbols into a frame, inside its header, two
  // slips placed from it, and the frames found again by the search 119 symbols after the start
  // of the second slip, while its header is still at the header tap. The words come at a low
  // symbol rate, so that the search is back before the true frame passes.
  localparam int OVERLAP_FRAMES = 24;
  localparam int OVERLAP_LOST = 4;
  localparam int OVERLAP_FALSE = 7;
  localparam int OVERLAP_INTO = 122;
  localparam int OVERLAP_GAP = 8;
  localparam int OVERLAP_WHOLE = 10;

  typedef struct {
    int  start;
    bit  search;
    bit  slip;
  } decision_seen_t;

  bit             overlap_run;
  int             overlap_from;
  int             overlap_until;
  int             overlap_words;
  int             overlap_late;
  int             overlap_bad;
  int             overlap_frames;
  int             overlap_id;
  logic    [23:0] overlap_code;
  decision_seen_t overlap_decided[$];
  counts_t        overlap_seen;

  always @(posedge clk) begin
    if (overlap_run && rst_n) begin
      if (u_gateway.decide) begin
        overlap_decided.push_back('{start: int'(u_gateway.decide_info.start),
                                    search: u_gateway.decide_info.search,
                                    slip: u_gateway.decide_info.slip});
      end
      if (u_gateway.decide != u_telemetry.decide || gw_evt !== tm_evt
          || gw_stat.state != tm_stat.state) begin
        $display("builds disagree on decisions, events or state");
        errors++;
      end
      overlap_seen.hdr_fail += int'(gw_evt.hdr_fail || gw_evt.hdr_mismatch);
      overlap_seen.slip += int'(gw_evt.slip);
      overlap_seen.lock_gain += int'(gw_evt.lock_gain);
      overlap_seen.lock_loss += int'(gw_evt.lock_loss);

      // a decision that reaches the output stage after the symbols it labels
      if (u_gateway.u_out.tag_late && u_gateway.u_out.i_valid && u_gateway.u_out.i_filled
          || u_telemetry.u_out.tag_late && u_telemetry.u_out.i_valid
          && u_telemetry.u_out.i_filled) begin
        overlap_late++;
      end

      // every frame from the one found again leaves whole and accepted
      if (gw_valid) begin
        for (int s = 0; s < WORD_SYMS; s++) begin
          int       t;
          int       q;
          field_e   field;
          sym_tag_t want;
          t = overlap_words * WORD_SYMS + s;
          if (t < overlap_from || t >= overlap_until) continue;
          q = (t - overlap_from) % frame_length(sc.fmt);
          field = layout(sc.fmt, q);
          if (q == 0) begin
            overlap_id = int'(gw_tags[s].frame_id);
            overlap_frames++;
          end
          want = '{
              field: field,
              sof: q == 0,
              eof: q == frame_length(sc.fmt) - 1,
              aborted: 1'b0,
              frame_id: FRAME_ID_W'(overlap_id),
              bank: 1'b0,
              hdr_known: field == FLD_HDR,
              hdr_bit: field == FLD_HDR && overlap_code[(q-sc.fmt.uw_len)/4]
          };
          if (gw_tags[s] !== want || tm_tags[s] !== want) begin
            if (overlap_bad < 20) $display("symbol %0d: got %s (telemetry %s), expected %s", t,
                                           tag_text(gw_tags[s]), tag_text(tm_tags[s]),
                                           tag_text(want));
            overlap_bad++;
          end
        end
        overlap_words++;
      end
    end
  end

  task automatic overlap(output int result);
    rdm_regs_pkg::word_t thresh;
    rdm_regs_pkg::word_t control;
    decision_seen_t      want          [$];
    int                  length;
    int                  words;
    int                  false_start;
    int                  into;
    int                  first;
    logic [HDR_BITS-1:0] info;

    errors = 0;
    checking = 1'b0;
    sc = new();
    sc.fmt = '{uw_len: 44, data_len: 101, pilot_en: 1'b0, pilot_code: 0, modulation: 1};
    sc.uw = 64'h0000_0086_3e4f_a97f;
    sc.freq = 0.0;
    sc.add_frames(OVERLAP_FRAMES);
    sc.build(32'h0be1_a900);
    length = frame_length(sc.fmt);

    // The unique words of frames OVERLAP_LOST to OVERLAP_FALSE are silent, so the flywheel
    // misses them up to the limit. A copy of the unique word follows 122 symbols (+into) into
    // frame OVERLAP_FALSE, and copies one symbol early and one symbol late lie where the
    // flywheel predicts the next two frames from it.
    for (int g = OVERLAP_LOST; g <= OVERLAP_FALSE; g++) begin
      for (int k = 0; k < sc.fmt.uw_len; k++) begin
        sc.re[sc.gen_start[g]+k] = 0;
        sc.im[sc.gen_start[g]+k] = 0;
      end
    end
    into = OVERLAP_INTO;
    void'($value$plusargs("into=%d", into));
    false_start = sc.gen_start[OVERLAP_FALSE] + into;
    want.push_back('{start: false_start, search: 1'b1, slip: 1'b0});
    want.push_back('{start: false_start + length - 1, search: 1'b0, slip: 1'b1});
    want.push_back('{start: false_start + 2 * length, search: 1'b0, slip: 1'b1});
    want.push_back('{start: false_start + 3 * length - into, search: 1'b1, slip: 1'b0});
    foreach (want[i]) begin
      if (i == 0 || i == 3) continue;
      for (int k = 0; k < sc.fmt.uw_len; k++) begin
        sc.re[want[i].start+k] = sc.re[sc.gen_start[0]+k];
        sc.im[want[i].start+k] = sc.im[sc.gen_start[0]+k];
      end
    end
    for (int k = 0; k < sc.fmt.uw_len; k++) begin
      sc.re[false_start+k] = sc.re[sc.gen_start[0]+k];
      sc.im[false_start+k] = sc.im[sc.gen_start[0]+k];
    end
    overlap_from = want[3].start;
    if (overlap_from != sc.gen_start[OVERLAP_FALSE+3]) $fatal(1, "overlap: misplaced frame start");
    for (int g = 1; g <= OVERLAP_WHOLE; g++) begin
      want.push_back('{start: overlap_from + g * length, search: 1'b0, slip: 1'b0});
    end
    info = {4'b0000, 5'(sc.fmt.pilot_code), sc.fmt.pilot_en, 2'(sc.fmt.modulation)};
    overlap_code = golay_encode(info);

    // the reset values of SYNC_THRESH and SYNC_CTRL
    thresh  = rdm_regs_pkg::cfg_reset(rdm_regs_pkg::R_SYNC_THRESH);
    control = rdm_regs_pkg::cfg_reset(rdm_regs_pkg::R_SYNC_CTRL);
    cfg.search_thresh = thresh[15:0];
    cfg.check_thresh  = thresh[31:16];
    cfg.miss_limit    = control[3:0];
    for (int b = 0; b < 2; b++) begin
      frame_cfg[b].uw_len     = UW_LEN_W'(sc.fmt.uw_len);
      frame_cfg[b].uw         = sc.uw;
      frame_cfg[b].data_len   = DATA_LEN_W'(sc.fmt.data_len);
      frame_cfg[b].pilot_en   = sc.fmt.pilot_en;
      frame_cfg[b].pilot_code = PILOT_CODE_W'(sc.fmt.pilot_code);
      frame_cfg[b].modulation = mod_e'(sc.fmt.modulation);
    end
    bank     = 1'b0;
    step     = '0;
    arm_hold = 1'b0;
    in_flush = '0;
    dropout  = '0;
    cut      = 1'b0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_freq  = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    words = sc.re.size() / WORD_SYMS;
    overlap_until = overlap_from + length * ((WORD_SYMS * (words - OUT_DELAY) - overlap_from)
        / length);
    overlap_words = 0;
    overlap_late = 0;
    overlap_bad = 0;
    overlap_frames = 0;
    overlap_id = 0;
    overlap_decided.delete();
    overlap_seen = '{default: 0};
    overlap_run = 1'b1;
    for (int w = 0; w < words; w++) begin
      sym_t [GW_WORD_PTS-1:0] gw_word;
      sym_t [TM_WORD_PTS-1:0] tm_word;
      for (int s = 0; s < WORD_SYMS; s++) begin
        sym_t point;
        point.re = SYM_W'(sc.re[w*WORD_SYMS+s]);
        point.im = SYM_W'(sc.im[w*WORD_SYMS+s]);
        gw_word[2*s] = point;
        gw_word[2*s+1] = '0;
        tm_word[s] = point;
      end
      gw_pts   <= gw_word;
      tm_pts   <= tm_word;
      in_freq  <= FREQ_W'(w);
      in_valid <= 1'b1;
      @(posedge clk);
      in_valid <= 1'b0;
      repeat (OVERLAP_GAP) @(posedge clk);
    end
    repeat (20) @(posedge clk);
    overlap_run = 1'b0;

    // the decisions from the false acquisition on
    first = -1;
    foreach (overlap_decided[i]) begin
      if (first < 0 && overlap_decided[i].search && overlap_decided[i].start == 16'(false_start))
        first = i;
    end
    if (first < 0) begin
      $display("overlap: no search decision at symbol %0d", false_start);
      errors++;
    end else begin
      foreach (want[i]) begin
        decision_seen_t got;
        if (first + i >= overlap_decided.size()) begin
          $display("overlap: decision %0d missing, expected at symbol %0d", i, want[i].start);
          errors++;
          break;
        end
        got = overlap_decided[first+i];
        if (got.start != int'(16'(want[i].start)) || got.search != want[i].search
            || got.slip != want[i].slip) begin
          $display("overlap: decision %0d at symbol %0d search %0b slip %0b, expected at %0d search %0b slip %0b",
                   i, got.start, got.search, got.slip, 16'(want[i].start), want[i].search,
                   want[i].slip);
          errors++;
        end
      end
    end
    $display("overlap: %0d failed headers, %0d slips, %0d lock losses, %0d lock gains, %0d late tags, %0d frames from symbol %0d checked, %0d tag errors",
             overlap_seen.hdr_fail, overlap_seen.slip, overlap_seen.lock_loss,
             overlap_seen.lock_gain, overlap_late, overlap_frames, overlap_from, overlap_bad);
    // the headers of the three frames placed on silent unique words fail, and that of the
    // false frame
    if (overlap_seen.hdr_fail != OVERLAP_FALSE - OVERLAP_LOST + 1 || overlap_seen.slip != 2
        || overlap_seen.lock_loss != 1 || overlap_seen.lock_gain != 2
        || gw_stat.state != SYNC_LOCK) begin
      $display("overlap: events differ from the scenario");
      errors++;
    end
    if (overlap_late != 0 || overlap_bad != 0 || overlap_frames < OVERLAP_WHOLE) begin
      $display("overlap: decisions late or frames lost after the acquisition");
      errors++;
    end
    errors += model_mismatches();
    result = errors;
  endtask

  task automatic run(input string test, output int result);
    lcg gaps;
    int words;
    if (test == "search_low") begin
      low_threshold = 1'b1;
      false_peaks(16, result);
      return;
    end
    if (test == "cancel_overlap") begin
      overlap(result);
      return;
    end
    if (test.substr(0, 4) == "lost_") begin
      lost(test, result);
      return;
    end
    if (test.substr(0, 11) == "false_peaks_") begin
      false_peaks(test.substr(14, test.len() - 1).atoi(), result);
      return;
    end
    errors          = 0;
    sym_errors      = 0;
    out_words       = 0;
    symbols_checked = 0;
    seen            = '{default: 0};
    found           = 0;
    fail_in_second  = 1'b0;
    refine_decided  = 0;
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
    step     = (sc.step_at.size() != 0) ? STEP_W'($rtoi(HALF_STEP * 65536.0)) << 16 : '0;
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

    flip_sym = -1;
    flip_wait = 0;
    flip_seen_hold = 1'b0;
    flip_start_seen = 1'b0;
    if (test == "bank_flip") flip_sym = sc.placed[6].start;
    if (test == "dropout_flip") flip_sym = sc.placed[9].start;
    checking = 1'b1;
    cut_word = -1;
    cut_frame_start = -1;
    cut_frame_end = -1;
    cut_frame_mode = 0;
    cut_data_syms = 0;
    cut_data_seen = 0;
    early_start.delete();
    early_end.delete();
    early_mode.delete();
    cut_late = 0;
    pad_eof = -1;
    pad_all = 1'b0;
    flush_words = 0;
    resumed_sof = 0;
    resumed_data = 0;
    if (test.substr(0, 3) == "cut_" || test.substr(0, 7) == "dropout_") begin
      int start5;
      int at;
      int cut_count;
      start5 = sc.placed[5].start;
      case (test)
        "dropout_uw": at = start5 + 10;
        // the correlator still holds the whole unique word of frame 5 when the cut comes
        "cut_uw": at = start5 + sc.fmt.uw_len + 4;
        // late enough that the first acquisition has locked
        "dropout_short": at = sc.placed[10].start + 60;
        "dropout_hdr": at = start5 + sc.fmt.uw_len + 40;
        // the second pilot block and the data after it, late enough that the frame is decided
        "dropout_pilot": at = start5 + sc.fmt.uw_len + HDR_SYMS + 2 * 64 + 32 + 10;
        // the cut at the end of the third pilot block, or one word after it, of frame 5 or 6,
        // whichever has that end on a word boundary
        "cut_pilot_end", "cut_pilot_after": begin
          at = sc.placed[5].start + sc.fmt.uw_len + HDR_SYMS + 3 * 64 + 3 * 32;
          if (at % WORD_SYMS != 0) at = sc.placed[6].start + sc.fmt.uw_len + HDR_SYMS + 3 * 64 + 3 * 32;
          if (at % WORD_SYMS != 0) $fatal(1, "%s: no pilot block ends on a word boundary", test);
          at = (test == "cut_pilot_end") ? at - 1 : at + WORD_SYMS - 1;
        end
        // The input stops near the end of frame 5 or 6, and the first flush word holds the
        // frame's last symbols or the ones after it. The first padding symbol lies 2 symbols
        // before the end of the frame, 3 after it (the last symbol the equalizer's taps reach
        // from the frame) or 4 after it (just out of reach).
        "dropout_pad_end", "dropout_pad_near", "dropout_pad_clear": begin
          int pad;
          int lead;
          lead = (test == "dropout_pad_end") ? -2 : (test == "dropout_pad_near") ? 3 : 4;
          pad = sc.placed[6].start + lead;
          if (lead < 0 && pad % WORD_SYMS >= WORD_SYMS + lead) pad = sc.placed[7].start + lead;
          if (lead < 0 && pad % WORD_SYMS >= WORD_SYMS + lead) $fatal(1, "%s: no frame end fits", test);
          if (lead <= 3) pad_eof = pad - lead - 1;
          pad_all = lead < 0;
          partial_real = pad % WORD_SYMS;
          cut_late = 1;
          at = pad - WORD_SYMS;
        end
        default: at = start5 + sc.fmt.uw_len + HDR_SYMS + 3 * 64 + 2 * 32 + 4;
      endcase
      cut_word = at / WORD_SYMS;
      flush_words = (test.substr(0, 3) == "cut_") ? 0 : 120;
      if (test == "dropout_partial") partial_real = 3;
      expect_cut(WORD_SYMS * (cut_word + 1 + cut_late));
      drive_cut(words, cut_word, flush_words, test.substr(0, 7) == "dropout_", cut_late != 0, gaps);
      repeat (20) @(posedge clk);
      @(negedge clk);
      // every frame that the cut drops counts once
      cut_count = 1;
      foreach (early_mode[i]) cut_count += int'(early_mode[i] == 2);
      if (seen.lock_loss != 1 || seen.lock_gain != 2 || seen.hdr_fail != 0 || seen.uw_miss != 0
          || seen.slip != 0 || seen.cut != cut_count) begin
        $display("cut events: loss %0d gain %0d fail %0d miss %0d slip %0d cut %0d of %0d",
                 seen.lock_loss, seen.lock_gain, seen.hdr_fail, seen.uw_miss, seen.slip, seen.cut,
                 cut_count);
        errors++;
      end
      if (test != "dropout_uw" && test != "dropout_hdr" && test != "dropout_short"
          && test != "cut_uw" && cut_late == 0 && cut_frame_mode != 1) begin
        $display("the frame at the cut was not placed");
        errors++;
      end
      if (test == "dropout_flip" && !(flip_seen_hold && flip_start_seen)) begin
        $display("bank flip after the dropout: hold %0b, new bank at the frame start %0b",
                 flip_seen_hold, flip_start_seen);
        errors++;
      end
      if (cut_frame_mode == 1 && cut_data_seen != cut_data_syms) begin
        $display("the frame at the cut carries %0d data symbols, its layout %0d before the cut",
                 cut_data_seen, cut_data_syms);
        errors++;
      end
      if (resumed_sof < 2 || resumed_data == 0) begin
        $display("no relock after the cut: %0d starts, %0d data symbols", resumed_sof,
                 resumed_data);
        errors++;
      end
      $display("%s: %0d symbols checked, frame at the cut %s, %0d earlier frames never placed, %0d frames after the cut, %0d errors",
               test, symbols_checked, (cut_frame_mode == 1) ? "trimmed and aborted" : "never placed",
               cut_count - 1, resumed_sof, errors);
      errors += model_mismatches();
      result = errors;
      return;
    end
    drive(words, gaps);
    repeat (20) @(posedge clk);
    @(negedge clk);
    if (test == "bank_flip" && !flip_seen_hold) begin
      $display("the chain never reached the bank flip target");
      errors++;
    end

    if (test == "refine_decide") begin
      $display("%0d flywheel decisions in a clock in which w_hat changed", refine_decided);
      if (refine_decided == 0) begin
        $display("no flywheel decision met a change of w_hat");
        errors++;
      end
    end
    if (test == "cancel_pending" && !fail_in_second) begin
      $display("the header failure did not come after the second search decision");
      errors++;
    end
    if (out_words != words - OUT_DELAY) begin
      $display("%0d output words, expected %0d", out_words, words - OUT_DELAY);
      errors++;
    end
    compare("frame_ok", seen.frame_ok, sc.counts.frame_ok, sc.counts.frame_ok + sc.ok_spread);
    compare("uw_miss", seen.uw_miss, sc.counts.uw_miss, sc.counts.uw_miss + sc.miss_spread);
    compare("slip", seen.slip, sc.counts.slip, sc.counts.slip);
    compare("slip_drop", seen.slip_drop, sc.counts.slip_drop, sc.counts.slip_drop);
    compare("hdr_fail", seen.hdr_fail, sc.counts.hdr_fail, sc.counts.hdr_fail);
    compare("hdr_mismatch", seen.hdr_mismatch, sc.counts.hdr_mismatch, sc.counts.hdr_mismatch);
    compare("lock_gain", seen.lock_gain, sc.counts.lock_gain, sc.counts.lock_gain);
    compare("lock_loss", seen.lock_loss, sc.counts.lock_loss, sc.counts.lock_loss);
    compare("cut", seen.cut, sc.counts.cut, sc.counts.cut);
    $display("%s: %0d frames placed, %0d symbols checked, %0d errors", test, sc.placed.size(),
             symbols_checked, errors);
    errors += model_mismatches();
    result = errors;
  endtask

endmodule
