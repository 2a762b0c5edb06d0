module tb_obuf;
  import rdm_pkg::*;
  import tb_obuf_model_pkg::*;

  // words of a 16-symbol unique word and the header with no data symbol, 13 when the first
  // data lane is not 0 because the frame's first and last words are shared with its neighbours
  localparam int HEADER_WORDS = 14;
  localparam int HEADER_WORDS_SHARED = 13;
  localparam int DROPOUT_WAIT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // run options
  int                       frames_total = 200;
  int                       beats_min = 1;
  int                       beats_max = 257;
  int                       word_rate = 830;
  int                       ready_rate = 1000;
  int                       stall_len = 0;
  int                       stall_period = 0;  // shortest gap between stalls
  int                       abort_rate = 0;
  int                       truncate_rate = 0;
  int                       misdeclare_rate = 0;
  int                       dropout_rate = 0;
  int                       marker_rate = 0;
  int                       early_rate = 0;
  int                       late_cut_rate = 0;
  bit                       expect_no_pad = 0;
  int                       reset_period = 0;
  int                       max_cycles = 2000000;
  int                       seed = 1;
  bit                       expect_no_drop = 0;
  bit                       no_drop_gateway = 0;
  bit                       expect_drop = 0;
  bit                       steady = 0;
  int                       format = 0;
  int                       stall_lead = -1;

  // input beat
  logic                     in_valid;
  logic       [TDATA_W-1:0] in_data;
  beat_info_t               in_info;
  frame_layout_t            in_layout;
  int                       frame_counts[$];
  dropout_t                 dropout;

  // the gateway LLR buffer and the telemetry soft-symbol buffer
  localparam int NDUT = 2;
  localparam int WIDTHS[NDUT] = '{BEAT_LLRS * LLR_W, WORD_SYMS * 2 * SOFT_W};
  localparam int ROWS_OF[NDUT] = '{GW_OBUF_ROWS, TM_OBUF_ROWS};

  logic       [NDUT-1:0]              tvalid;
  logic       [NDUT-1:0]              tready;
  logic       [NDUT-1:0][TDATA_W-1:0] tdata;
  logic       [NDUT-1:0][TUSER_W-1:0] tuser;
  logic       [NDUT-1:0]              tlast;
  obuf_stat_t [NDUT-1:0]              stat;
  obuf_evt_t  [NDUT-1:0]              evt;

  for (genvar d = 0; d < NDUT; d++) begin : g_dut
    rdm_obuf #(
        .DATA_W      (WIDTHS[d]),
        .DROPOUT_WAIT(DROPOUT_WAIT),
        .ROWS        (ROWS_OF[d])
    ) u_dut (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_dropout(dropout),
        .i_valid (in_valid),
        .i_data  (in_data[WIDTHS[d]-1:0]),
        .i_info  (in_info),
        .i_layout(in_layout),
        .o_tvalid(tvalid[d]),
        .i_tready(tready[d]),
        .o_tdata (tdata[d]),
        .o_tuser (tuser[d]),
        .o_tlast (tlast[d]),
        .o_stat  (stat[d]),
        .o_evt   (evt[d])
    );

    // axi4-stream rules on the port
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      tvalid[d] && !tready[d] |=> tvalid[d] && $stable(
        tdata[d]
    ) && $stable(
        tuser[d]
    ) && $stable(
        tlast[d]
    ));

    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> !tvalid[d]);
  end

  obuf_model model[NDUT];

  // stimulus state
  int cycle = 0;
  int frames_sent = 0;
  int frame_id = 0;
  int header_words = HEADER_WORDS;
  int header_left = HEADER_WORDS;
  int beat_k = 0;
  int beat_n = 0;
  int declared = 0;
  int cut_at = -1;
  bit stopping = 0;
  bit restart = 0;
  int stall_left[NDUT];
  int gap_left[NDUT];
  int resets = 0;
  int dropouts = 0;
  int markers = 0;

  // pilot words after each beat, and words of the frame not yet sent
  int frame_gaps[$];
  int pilot_left = 0;
  int frame_words_left = 0;
  int rate_acc = 0;

  // stalls placed before the first beat of a target frame
  bit target_cur = 0;
  bit stall_now = 0;
  int stall_age = 0;
  int stalls_placed = 0;
  int stalls_hit = 0;
  int hit_level_max = 0;

  // dropout in progress: clocks left with no input, and the clock at which the end marker of
  // the cut frame arrives (-1 for none)
  int dropout_left = 0;
  int marker_at = -1;
  int marker_id = 0;

  // a dropout that starts while the last beats of a whole frame are still on their way
  int early_at = -1;
  bit early_active = 0;
  bit final_dropout = 0;

  // a frame cut at the end of its data: the dropout starts while its beats still arrive, and
  // its aborted end marker takes the place of beat late_at
  int late_at = -1;
  int late_cuts = 0;

  function automatic logic [TDATA_W-1:0] random_data();
    logic [TDATA_W-1:0] v;
    for (int w = 0; w < TDATA_W / 32; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // words of a frame with first data lane a and spacing P: the last beat of every segment but
  // the last is followed by the pilot words, four when a is 0 and three otherwise
  function automatic int layout_words(frame_layout_t layout, int n);
    int blocks;
    blocks = layout.segment == 0 ? 0 : (n - 1) / int'(layout.segment);
    return (int'(layout.lane) + n + 32 * blocks - 1) / 8 + 1;
  endfunction

  function automatic int layout_beats(frame_layout_t layout, int n);
    int blocks;
    blocks = layout.segment == 0 ? 0 : (n - 1) / int'(layout.segment);
    return layout_words(layout, n) - (layout.lane == 0 ? 4 : 3) * blocks;
  endfunction

  task automatic set_layout(frame_layout_t layout);
    int k;
    int data_left;
    in_layout = layout;
    layout_counts(layout, frame_counts);
    frame_gaps.delete();
    data_left = int'(layout.data_len);
    while (data_left > 0) begin
      int left;
      left = (layout.segment == 0 || int'(layout.segment) > data_left) ? data_left
          : int'(layout.segment);
      data_left -= left;
      k = (int'(layout.lane) + left + 7) / 8;
      repeat (k - 1) frame_gaps.push_back(0);
      frame_gaps.push_back(data_left > 0 ? (layout.lane == 0 ? 4 : 3) : 0);
    end
    if (frame_gaps.size() != frame_counts.size()) $fatal(1, "pilot words do not match the beats");
  endtask

  // a layout of exactly the given number of beats, with pilots where one fits
  task automatic pick_layout(int beats);
    int fits[$];
    frame_layout_t layout;
    layout.lane = 3'(pick(0, 7));
    layout.segment = ($urandom % 2) ? SEGMENT_W'(32 * pick(1, 32)) : '0;
    for (int n = 1; n <= 2048; n++) begin
      int words;
      words = layout_beats(layout, n);
      if (words == beats) fits.push_back(n);
      if (words > beats) break;
    end
    // beyond 257 beats only short pilot spacings fit
    for (int p = 1; p <= 32 && fits.size() == 0 && beats > 257; p++) begin
      layout.segment = SEGMENT_W'(32 * p);
      layout.lane = 3'(pick(1, 7));
      for (int n = 1; n <= 2048; n++) begin
        if (layout_beats(layout, n) == beats) fits.push_back(n);
      end
    end
    if (fits.size() == 0) begin
      int lo;
      int hi;
      layout.segment = '0;
      if (beats == 257 && layout.lane == 0) layout.lane = 3'(pick(1, 7));
      lo = 8 * (beats - 1) - int'(layout.lane) + 1;
      hi = 8 * beats - int'(layout.lane);
      if (lo < 1) lo = 1;
      if (hi > 2048) hi = 2048;
      fits.push_back(pick(lo, hi));
    end
    layout.data_len = DATA_LEN_W'(fits[pick(0, fits.size() - 1)]);
    set_layout(layout);
    if (frame_counts.size() != beats) $fatal(1, "no layout of %0d beats", beats);
  endtask

  // the largest frames: 2,048 data symbols off lane 0, without pilots (257 beats) or with
  // pilot spacing 32 (320 beats)
  task automatic largest_layout(bit pilots);
    frame_layout_t layout;
    layout.lane = 3'(pick(1, 7));
    layout.segment = pilots ? SEGMENT_W'(32) : '0;
    layout.data_len = DATA_LEN_W'(2048);
    set_layout(layout);
  endtask

  task automatic next_frame();
    frame_id = (frame_id + 1) % (1 << FRAME_ID_W);
    // format 1 alternates the two largest frames, format 2 sends pilot spacing 32 only
    if (format == 0) begin
      beat_n = pick(beats_min, beats_max);
      pick_layout(beat_n);
    end else begin
      target_cur = is_target(frames_sent);
      largest_layout(target_cur);
      beat_n = frame_counts.size();
    end
    pilot_left = 0;
    frame_words_left = beat_n;
    foreach (frame_gaps[k]) frame_words_left += frame_gaps[k];
    beat_k   = 0;
    cut_at   = -1;
    declared = beat_n;
    if (misdeclare_rate > 0 && int'($urandom % 1000) < misdeclare_rate) begin
      declared = ($urandom % 2) ? beat_n + pick(1, 20) : pick(1, beat_n);
    end
    if ((truncate_rate > 0 && int'($urandom % 1000) < truncate_rate
        || dropout_rate > 0 && int'($urandom % 1000) < dropout_rate) && beat_n > 1) begin
      cut_at = pick(1, beat_n - 1);
    end
    early_at = -1;
    if (early_rate > 0 && int'($urandom % 1000) < early_rate && cut_at < 0) begin
      early_at = pick(beat_n > 8 ? beat_n - 8 : 0, beat_n - 1);
    end
    late_at = -1;
    if (late_cut_rate > 0 && int'($urandom % 1000) < late_cut_rate && cut_at < 0
        && early_at < 0 && beat_n > 1) begin
      late_at = pick(beat_n > 8 ? beat_n - 8 : 1, beat_n - 1);
      early_at = late_at > 24 ? late_at - pick(1, 24) : 0;
      cut_at = late_at + 1;
    end
  endtask

  // the input stops in the frame; the watchdog reports it some clocks later
  task automatic start_dropout();
    dropouts++;
    dropout_left = pick(8, 3 * DROPOUT_WAIT);
    marker_id = frame_id;
    marker_at = -1;
    if (marker_rate > 0 && int'($urandom % 1000) < marker_rate) begin
      marker_at = pick(1, dropout_left);
    end
  endtask

  // one clock of a dropout: the start pulse, then the marker if any, then the input returns
  task automatic drive_dropout();
    dropout.start = dropout_left > 0 && !dropout.active;
    dropout.active = dropout_left > 0;
    if (dropout_left == marker_at) begin
      markers++;
      in_valid = 1'b1;
      in_info.first = 1'b0;
      in_info.last = 1'b1;
      in_info.aborted = 1'b1;
      in_info.count = ($urandom % 2) ? '0 : SYM_CNT_W'(pick(1, 8));
      in_info.frame_id = FRAME_ID_W'(marker_id);
    end
    if (dropout_left > 0) dropout_left--;
  endtask

  // a stall of stall_len clocks that ends as the first beat of the next target frame arrives,
  // started only once the previous one has drained
  function automatic bit is_target(int frame);
    return format == 2 || (format == 1 && frame % 2 == 0);
  endfunction

  task automatic place_stall();
    int to_first;
    bit target;
    if (stall_lead < 0 || stopping) return;
    target = beat_k == 0 ? target_cur : is_target(frames_sent + 1);
    to_first = beat_k == 0 ? header_left : frame_words_left + header_words;
    if (target && to_first == stall_lead && stall_left[0] == 0 && model[0].queue.size() <= 32)
    begin
      stall_now = 1'b1;
      stalls_placed++;
    end
  endtask

  // one clock of input words; a word is a beat once the header words of its frame have passed
  task automatic drive_input();
    in_valid = 1'b0;
    in_info  = '0;
    in_data  = random_data();
    if (early_active) dropout.start = 1'b0;
    if (!early_active && (dropout_left > 0 || dropout.active)) begin
      drive_dropout();
      return;
    end
    if (restart) begin
      restart = 0;
      header_left = 0;
      next_frame();
    end else if (steady) begin
      rate_acc += word_rate;
      if (rate_acc < 1000) return;
      rate_acc -= 1000;
    end else if (int'($urandom % 1000) >= word_rate) begin
      return;
    end
    if (header_left > 0) begin
      header_left--;
      place_stall();
      return;
    end
    if (stopping && beat_k == 0) return;
    if (pilot_left > 0) begin
      pilot_left--;
      frame_words_left--;
      place_stall();
      return;
    end
    if (beat_k == 0 && target_cur && stall_left[0] > 0) begin
      stall_age = stall_len - stall_left[0];
      if (stall_age + 8 >= stall_len) begin
        stalls_hit++;
        if (model[0].used > hit_level_max) hit_level_max = model[0].used;
      end
    end
    in_valid = 1'b1;
    in_info.first = (beat_k == 0);
    in_info.beats = (beat_k == 0) ? BEATS_W'(declared) : '0;
    in_info.last = (beat_k == beat_n - 1);
    in_info.count = SYM_CNT_W'(frame_counts[beat_k]);
    in_info.frame_id = FRAME_ID_W'(frame_id);
    in_info.aborted = abort_rate > 0 && int'($urandom % 1000) < abort_rate;
    if (beat_k == late_at) begin
      late_cuts++;
      in_info.last = 1'b1;
      in_info.aborted = 1'b1;
      in_info.count = ($urandom % 2) ? SYM_CNT_W'(WORD_SYMS) : SYM_CNT_W'(pick(0, 8));
    end
    if (beat_k == early_at) begin
      dropouts++;
      dropout.start = 1'b1;
      dropout.active = 1'b1;
      early_active = 1'b1;
    end
    pilot_left = frame_gaps[beat_k];
    frame_words_left--;
    beat_k++;
    place_stall();
    if (beat_k == beat_n || beat_k == cut_at) begin
      if (beat_k == cut_at && truncate_rate == 0 && late_at < 0) start_dropout();
      if (early_active) begin
        early_active = 1'b0;
        dropout_left = pick(DROPOUT_WAIT + 8, 3 * DROPOUT_WAIT);
        marker_at = -1;
      end
      frames_sent++;
      header_left = header_words;
      next_frame();
    end
  endtask

  task automatic drive_ready();
    for (int d = 0; d < NDUT; d++) begin
      if (stopping) begin
        tready[d] = 1'b1;
      end else if (stall_now) begin
        stall_left[d] = stall_len - 1;
        tready[d] = 1'b0;
      end else if (stall_left[d] > 0) begin
        stall_left[d]--;
        tready[d] = 1'b0;
      end else begin
        if (stall_period > 0 && stall_lead < 0) begin
          if (gap_left[d] == 0) begin
            stall_left[d] = stall_len;
            gap_left[d]   = pick(stall_period, 2 * stall_period);
          end else begin
            gap_left[d]--;
          end
        end
        tready[d] = int'($urandom % 1000) < ready_rate;
      end
    end
    stall_now = 1'b0;
  endtask

  // scoreboard, sampled before each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int d = 0; d < NDUT; d++) begin
      if (!rst_n) begin
        model[d].reset();
      end else begin
        model[d].step(in_valid, in_data, in_info, in_layout, dropout, tvalid[d] && tready[d], tdata[d],
                      tuser[d],
                      tlast[d], int'(stat[d].level), evt[d].frame_out, evt[d].frame_drop,
                      evt[d].frame_abort);
      end
    end
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic check_totals();
    if (late_cut_rate > 0 && late_cuts == 0) $fatal(1, "no frame was cut at the end of its data");
    if (stall_lead >= 0) begin
      $display("stalls placed %0d, ending at a first beat %0d, highest level there %0d beats",
               stalls_placed, stalls_hit, 2 * hit_level_max);
      if (stalls_hit == 0 || stalls_hit * 2 < stalls_placed)
        $fatal(1, "the stalls missed the first beats of the target frames");
    end
    for (int d = 0; d < NDUT; d++) begin
      if (model[d].queue.size() != 0) begin
        $fatal(1, "%s: %0d beats never left", model[d].name, model[d].queue.size());
      end
      $display("%s: admitted %0d dropped %0d out %0d aborted %0d padded %0d beats %0d resets %0d dropouts %0d markers %0d",
               model[d].name, model[d].admitted,
               model[d].dropped, model[d].frames_out, model[d].frames_aborted,
               model[d].frames_padded, model[d].beats_out, resets, dropouts, markers);
      $display("%s: highest level %0d beats", model[d].name, 2 * model[d].max_used);
      if (late_cut_rate > 0) $display("%s: frames cut at the end of their data %0d", model[d].name, late_cuts);
      if ((expect_no_drop || (no_drop_gateway && d == 0)) && model[d].dropped != 0)
        $fatal(1, "%s: frames dropped", model[d].name);
      if (expect_drop && model[d].dropped == 0) $fatal(1, "%s: no frame dropped", model[d].name);
      if (model[d].frames_out == 0) $fatal(1, "%s: no frame left the buffer", model[d].name);
      if (abort_rate > 0 && model[d].frames_aborted == 0) begin
        $fatal(1, "%s: no aborted frame left the buffer", model[d].name);
      end
      if (expect_no_pad && (model[d].frames_padded != 0 || dropouts == 0)) begin
        $fatal(1, "%s: %0d frames padded after %0d dropouts late in whole frames", model[d].name,
               model[d].frames_padded, dropouts);
      end
      if ((truncate_rate > 0 || dropout_rate > 0 || late_cut_rate > 0)
          && model[d].frames_padded == 0) begin
        $fatal(1, "%s: no frame was completed with zero beats", model[d].name);
      end
    end
  endtask

  initial begin
    void'($value$plusargs("frames=%d", frames_total));
    void'($value$plusargs("bmin=%d", beats_min));
    void'($value$plusargs("bmax=%d", beats_max));
    void'($value$plusargs("rate=%d", word_rate));
    void'($value$plusargs("ready=%d", ready_rate));
    void'($value$plusargs("stall_len=%d", stall_len));
    void'($value$plusargs("stall_period=%d", stall_period));
    void'($value$plusargs("abort=%d", abort_rate));
    void'($value$plusargs("truncate=%d", truncate_rate));
    void'($value$plusargs("misdeclare=%d", misdeclare_rate));
    void'($value$plusargs("dropout=%d", dropout_rate));
    void'($value$plusargs("marker=%d", marker_rate));
    void'($value$plusargs("early=%d", early_rate));
    void'($value$plusargs("late_cut=%d", late_cut_rate));
    expect_no_pad = $test$plusargs("expect_no_pad");
    void'($value$plusargs("reset_period=%d", reset_period));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("seed=%d", seed));
    expect_no_drop = $test$plusargs("expect_no_drop");
    expect_drop = $test$plusargs("expect_drop");
    no_drop_gateway = $test$plusargs("no_drop_gateway");
    steady = $test$plusargs("steady");
    void'($value$plusargs("format=%d", format));
    if (format != 0) header_words = HEADER_WORDS_SHARED;
    // the stall ends as the target frame's first beat arrives, which is the word after the
    // stall_lead words that follow the word in the stall's first clock
    if ($test$plusargs("place_stalls")) stall_lead = (stall_len - 1) * word_rate / 1000 - 1;
    void'($value$plusargs("stall_lead=%d", stall_lead));
    void'($urandom(seed));

    for (int d = 0; d < NDUT; d++) begin
      model[d] = new($sformatf("obuf%0d_rows%0d", WIDTHS[d], ROWS_OF[d]), ROWS_OF[d], WIDTHS[d],
                     DROPOUT_WAIT);
      stall_left[d] = 0;
      gap_left[d] = pick(0, stall_period);
    end
    in_valid = 1'b0;
    in_data  = '0;
    in_info  = '0;
    dropout  = '0;
    tready   = '0;
    next_frame();

    // reset with traffic on the input
    repeat (5) begin
      @(negedge clk);
      drive_input();
      drive_ready();
    end
    rst_n   = 1'b1;
    restart = 1;

    while (frames_sent < frames_total) begin
      @(negedge clk);
      if (reset_period > 0 && int'($urandom % reset_period) == 0) begin
        rst_n = 1'b0;
        resets++;
        dropout_left = 0;
        early_active = 0;
        repeat (pick(
            1, 4
        )) begin
          drive_input();
          drive_ready();
          @(negedge clk);
        end
        rst_n   = 1'b1;
        restart = 1;
      end
      drive_input();
      drive_ready();
    end

    // finish the open frame, then drain
    stopping = 1;
    for (int c = 0; c < 20000; c++) begin
      @(negedge clk);
      // a final dropout closes a frame left open by a cut
      if (beat_k == 0 && !final_dropout && !dropout.active) begin
        final_dropout = 1'b1;
        dropout_left = DROPOUT_WAIT + 10;
        marker_at = -1;
      end
      drive_input();
      drive_ready();
      if (beat_k == 0 && model[0].queue.size() == 0 && model[1].queue.size() == 0
          && tvalid == '0 && c > 16 && !dropout.active)
        break;
    end
    repeat (8) @(negedge clk);
    check_totals();
    $display("TEST PASSED");
    $finish;
  end

endmodule
