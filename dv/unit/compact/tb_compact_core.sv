module tb_compact_core
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES,
    parameter int WORD_PTS = GW_WORD_PTS
) (
    input logic i_clk,
    input logic i_enable
);

  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int PAIR_PTS = WORD_PTS / WORD_SYMS;

  logic                rst_n;
  logic                valid;
  logic [ COUNT_W-1:0] count;
  logic                parity;
  sym_t [   LANES-1:0] pts;
  logic [  FREQ_W-1:0] freq;
  logic                out_valid;
  sym_t [WORD_PTS-1:0] out_pts;
  logic [  FREQ_W-1:0] out_freq;
  logic [WORD_SYMS-1:0] out_flush;
  dropout_t            dropout;

  rdm_compact #(
      .LANES   (LANES),
      .WORD_PTS(WORD_PTS)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n  (rst_n),
      .i_dropout(dropout),
      .i_valid (valid),
      .i_count (count),
      .i_parity(parity),
      .i_pts   (pts),
      .i_freq  (freq),
      .o_valid (out_valid),
      .o_pts   (out_pts),
      .o_freq  (out_freq),
      .o_flush (out_flush)
  );

  // a symbol as the pairing rules of the specification define it
  typedef struct {
    int on_id;
    int mid_id;
    logic [FREQ_W-1:0] freq;
    bit zero;
    bit mid_zero;
  } symbol_t;

  class word_item;
    int cycle;
    bit all_zero;
    symbol_t syms[WORD_SYMS];
  endclass

  int cycle;
  int errors;
  int words_out;
  int symbols_in;
  int vectors_in;
  int full_vectors;
  int empty_vectors;
  int split_pairs;
  int discards;
  int pad_symbols;
  int zero_words;
  int flushes;
  int orphans;
  bit no_order;
  symbol_t model_q[$];
  word_item expect_q[$];

  // reference model state
  bit pend_valid;
  int pend_id;
  logic [FREQ_W-1:0] pend_freq;

  always @(posedge i_clk) cycle <= cycle + 1;

  function automatic sym_t point_of(int id);
    sym_t p;
    p.re = SYM_W'(id);
    p.im = SYM_W'(id >>> SYM_W);
    return p;
  endfunction

  function automatic void model_vector(int n, bit par, int ids[], logic [FREQ_W-1:0] tag);
    word_item item;
    for (int j = 0; j < n; j++) begin
      if ((par ^ j[0]) == 1'b0) begin
        if (pend_valid) discards++;
        pend_valid = 1'b1;
        pend_id = ids[j];
        pend_freq = tag;
      end else if (pend_valid) begin
        if (j == 0) split_pairs++;
        model_q.push_back('{pend_id, ids[j], pend_freq, 1'b0, 1'b0});
        symbols_in++;
        pend_valid = 1'b0;
      end else begin
        discards++;
      end
    end
    if (model_q.size() >= WORD_SYMS) begin
      item = new();
      item.cycle = cycle + 2;
      for (int s = 0; s < WORD_SYMS; s++) item.syms[s] = model_q.pop_front();
      expect_q.push_back(item);
    end
    if (model_q.size() >= WORD_SYMS) begin
      $error("model holds a second word after one vector");
      errors++;
    end
  endfunction

  always @(negedge i_clk) begin
    if (i_enable && rst_n) begin
      if (expect_q.size() > 0 && expect_q[0].cycle < cycle) begin
        $error("word expected in cycle %0d did not come out", expect_q[0].cycle);
        errors++;
        void'(expect_q.pop_front());
      end
      if (out_valid) begin
        if (expect_q.size() == 0 || expect_q[0].cycle != cycle) begin
          $error("unexpected word in cycle %0d", cycle);
          errors++;
        end else begin
          check_word(expect_q.pop_front());
        end
      end
    end
  end

  function automatic void check_word(word_item item);
    sym_t want;
    words_out++;
    if (!item.all_zero && out_freq != item.syms[0].freq) begin
      $error("word %0d: freq %h, expected %h", words_out, out_freq, item.syms[0].freq);
      errors++;
    end
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (out_flush[s] != item.syms[s].zero) begin
        $error("word %0d symbol %0d: flush flag %0b, expected %0b", words_out, s, out_flush[s],
               item.syms[s].zero);
        errors++;
      end
      want = item.syms[s].zero ? '0 : point_of(item.syms[s].on_id);
      if (out_pts[s*PAIR_PTS] != want) begin
        $error("word %0d symbol %0d: on-time point %h, expected id %0d", words_out, s,
               out_pts[s*PAIR_PTS], item.syms[s].on_id);
        errors++;
      end
      if (PAIR_PTS == 2) begin
        want = (item.syms[s].zero || item.syms[s].mid_zero) ? '0 : point_of(item.syms[s].mid_id);
        if (out_pts[2*s+1] != want) begin
          $error("word %0d symbol %0d: mid-symbol point %h, expected id %0d", words_out, s,
                 out_pts[2*s+1], item.syms[s].mid_id);
          errors++;
        end
      end
    end
  endfunction

  // independent ordering check for an unbroken stream: symbol k is instants 2k and 2k+1
  int next_on_id;
  bit breaks;

  always @(negedge i_clk) begin
    if (i_enable && rst_n && out_valid && !breaks && !no_order) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (out_pts[s*PAIR_PTS] != point_of(
                next_on_id
            ) || (PAIR_PTS == 2 && out_pts[s*PAIR_PTS+1] != point_of(
                next_on_id + 1
            ))) begin
          $error("symbol with on-time instant %0d lost, repeated or mispaired", next_on_id);
          errors++;
        end
        next_on_id += 2;
      end
    end
  end

  // instant numbering carries on across dropouts and restarts at reset, as in rdm_ictl
  int instant;
  bit kind;

  // the k-th symbol without the flush flag holds on-time instant 2k, across dropouts too
  int map_next;
  bit map_check;

  always @(negedge i_clk) begin
    if (i_enable && rst_n && out_valid && map_check) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (!out_flush[s]) begin
          if (out_pts[s*PAIR_PTS] != point_of(map_next)) begin
            $error("unflagged symbol %0d: on-time point %h, expected instant %0d", map_next / 2,
                   out_pts[s*PAIR_PTS], map_next);
            errors++;
          end
          map_next += 2;
        end
      end
    end
  end

  task automatic run(int vectors, int gap_percent, int full_percent, int break_percent);
    int n;
    int ids[];
    logic [FREQ_W-1:0] tag;
    ids = new[LANES];
    for (int v = 0; v < vectors; v++) begin
      @(negedge i_clk);
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        valid = 1'b0;
        @(negedge i_clk);
      end
      case ($urandom_range(
          0, 99
      ) < full_percent ? 0 : $urandom_range(
          1, 4
      ))
        0: n = LANES;
        1: n = 0;
        default: n = $urandom_range(0, LANES);
      endcase
      if ($urandom_range(0, 99) < break_percent) begin
        kind = !kind;
        instant++;
      end
      tag = $urandom();
      valid = 1'b1;
      count = COUNT_W'(n);
      parity = kind;
      freq = tag;
      for (int j = 0; j < LANES; j++) begin
        ids[j] = j < n ? instant + j : 32'h7fff_0000 + j;
        pts[j] = point_of(ids[j]);
      end
      if (n == LANES) full_vectors++;
      if (n == 0) empty_vectors++;
      vectors_in++;
      model_vector(n, kind, ids, tag);
      instant += n;
      if (n[0]) kind = !kind;
    end
    @(negedge i_clk);
    valid = 1'b0;
    repeat (4) @(negedge i_clk);
  endtask

  // dropout: the held symbols leave padded with zero points, then zero words until input returns
  task automatic dropout_gap(int idle);
    word_item item;
    int zeros;
    @(negedge i_clk);
    valid = 1'b0;
    dropout.start = 1'b1;
    dropout.active = 1'b1;
    // a pending on-time point leaves as a symbol of its own with a zero mid point
    if (pend_valid) begin
      model_q.push_back('{pend_id, 0, pend_freq, 1'b0, 1'b1});
      symbols_in++;
      orphans++;
    end
    pend_valid = 1'b0;
    flushes++;
    zeros = 0;
    for (int k = 0; k < idle; k++) begin
      @(negedge i_clk);
      dropout.start = 1'b0;
      if (model_q.size() > 0 || zeros < FLUSH_WORDS) begin
        item = new();
        item.cycle = cycle + 1;
        item.all_zero = model_q.size() == 0;
        for (int s = 0; s < WORD_SYMS; s++) begin
          if (model_q.size() > 0) begin
            item.syms[s] = model_q.pop_front();
          end else begin
            item.syms[s] = '{0, 0, '0, 1'b1, 1'b0};
            if (!item.all_zero) pad_symbols++;
          end
        end
        if (item.all_zero) begin
          zeros++;
          zero_words++;
        end
        expect_q.push_back(item);
      end
    end
    dropout.active = 1'b0;
  endtask

  // reset with symbols held and possibly a flush running, then a vector in the first clock after
  int resets;

  task automatic reset_gap();
    @(posedge i_clk);
    rst_n <= 1'b0;
    @(negedge i_clk);
    resets++;
    valid = 1'b0;
    dropout = '0;
    while (expect_q.size() > 0 && expect_q[expect_q.size()-1].cycle >= cycle) begin
      void'(expect_q.pop_back());
    end
    model_q.delete();
    pend_valid = 1'b0;
    instant = 0;
    kind = 1'b0;
    repeat ($urandom_range(1, 3)) begin
      @(negedge i_clk);
      if (out_valid) begin
        $error("word out in reset, cycle %0d", cycle);
        errors++;
      end
    end
    @(posedge i_clk);
    rst_n <= 1'b1;
  endtask

  task automatic run_resets(int rounds);
    for (int r = 0; r < rounds; r++) begin
      run($urandom_range(1, 60), 0, 10, 0);
      if ($urandom_range(0, 1)) dropout_gap($urandom_range(1, 20));
      reset_gap();
    end
    run(50, 0, 10, 0);
  endtask

  task automatic run_flush(int rounds);
    for (int r = 0; r < rounds; r++) begin
      // no gaps, because a gap before the first vector after a flush would extend the flush
      run($urandom_range(1, 60), 0, 10, 0);
      dropout_gap($urandom_range(0, 1) ? $urandom_range(1, 40) : $urandom_range(
                  FLUSH_WORDS, FLUSH_WORDS + 40));
    end
    run(50, 0, 10, 0);
  endtask

  initial begin
    string test;
    cycle = 0;
    errors = 0;
    words_out = 0;
    symbols_in = 0;
    vectors_in = 0;
    full_vectors = 0;
    empty_vectors = 0;
    split_pairs = 0;
    discards = 0;
    pad_symbols = 0;
    zero_words = 0;
    flushes = 0;
    resets = 0;
    no_order = 1'b0;
    orphans = 0;
    instant = 0;
    kind = 1'b0;
    map_next = 0;
    map_check = 1'b0;
    dropout = '0;
    next_on_id = 0;
    pend_valid = 1'b0;
    breaks = 1'b0;
    rst_n = 1'b0;
    valid = 1'b0;
    @(posedge i_clk);
    if (i_enable) begin
      if (!$value$plusargs("test=%s", test)) test = "random";
      repeat (3) @(negedge i_clk);
      rst_n = 1'b1;
      case (test)
        "random": run(20000, 20, 10, 0);
        "full":   run(5000, 0, 90, 0);
        "flush": begin
          no_order = 1'b1;
          map_check = 1'b1;
          run_flush(60);
        end
        "reset": begin
          no_order = 1'b1;
          run_resets(60);
        end
        "breaks": begin
          breaks = 1'b1;
          run(20000, 10, 10, 3);
        end
        default:  $fatal(1, "unknown test %s", test);
      endcase
      if (expect_q.size() != 0) begin
        $error("%0d words never came out", expect_q.size());
        errors++;
      end
      // a reset loses the held symbols, so only the word check counts then
      if (words_out == 0 || (resets == 0 && (words_out - zero_words) * WORD_SYMS - pad_symbols
          + model_q.size() != symbols_in)) begin
        $error("%0d symbols in, %0d words out, %0d held", symbols_in, words_out, model_q.size());
        errors++;
      end
      if (full_vectors == 0 || empty_vectors == 0 || split_pairs == 0 || (breaks && discards == 0)
          || (test == "flush" && (zero_words < FLUSH_WORDS || pad_symbols == 0 || orphans == 0))) begin
        $error("stimulus missed a case: %0d full, %0d empty vectors, %0d split pairs, %0d discards",
               full_vectors, empty_vectors, split_pairs, discards);
        errors++;
      end
      $display(
          "lanes %0d test %s: %0d vectors (%0d full, %0d empty), %0d symbols, %0d words, %0d split pairs, %0d discards, %0d flushes, %0d orphans, %0d zero words, %0d pad symbols",
          LANES, test, vectors_in, full_vectors, empty_vectors, symbols_in, words_out, split_pairs,
          discards, flushes, orphans, zero_words, pad_symbols);
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
