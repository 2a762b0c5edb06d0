module rdm_tb_sync_check
  import rdm_pkg::*;
#(
    parameter int    WORD_PTS = GW_WORD_PTS,
    parameter int    INSTANCE = 0,
    parameter string NAME     = "sync"
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input sync_cfg_t                  i_cfg,
    input frame_cfg_t [          1:0] i_frame_cfg,
    input logic                       i_bank,
    input dropout_t                   i_dropout,
    input logic                       i_cut,
    input logic                       i_arm_hold,
    input logic                       i_timing_lock,
    input logic                       i_valid,
    input sym_t       [ WORD_PTS-1:0] i_pts,
    input logic       [WORD_SYMS-1:0] i_flush,
    input logic       [   FREQ_W-1:0] i_freq,
    input logic       [   STEP_W-1:0] i_step,
    input logic                       i_out_valid,
    input sym_t       [ WORD_PTS-1:0] i_out_pts,
    input logic       [   FREQ_W-1:0] i_out_freq,
    input logic       [   STEP_W-1:0] i_out_step,
    input sym_tag_t   [WORD_SYMS-1:0] i_out_tags,
    input logic       [  BEATS_W-1:0] i_out_beats,
    input logic       [WORD_SYMS-1:0] i_out_flush,
    input logic                       i_out_loss_mark,
    input logic                       i_out_cut_mark,
    input logic       [         31:0] i_out_sym,
    input logic                       i_next_valid,
    input logic       [         31:0] i_next_sym,
    input logic       [         13:0] i_frame_len,
    input logic                       i_arm,
    input logic       [         31:0] i_arm_sym,
    input sync_stat_t                 i_stat,
    input logic       [         15:0] i_w_hat,
    input logic                       i_header_valid,
    input logic       [         23:0] i_header_code,
    input sync_evt_t                  i_evt
);

  import "DPI-C" function int rdm_dpi_sync(
    input int inst,
    input int rst_n,
    input bit [35:0] cfg,
    input longint banks[12],
    input int bank,
    input int dropout_start,
    input int dropout_active,
    input int cut,
    input int arm_hold,
    input int timing_lock,
    input int valid,
    input bit [511:0] pts,
    input int word_pts,
    input int flush,
    input int freq,
    input longint step,
    output bit [511:0] out_pts,
    output bit [103:0] out_tags,
    output longint vals[29]
  );
  import "DPI-C" function longint rdm_dpi_sync_get(
    input int inst,
    input string key
  );

  localparam int EVENTS = 9;
  localparam int VAL_VALID = 0;
  localparam int VAL_FREQ = 1;
  localparam int VAL_FLUSH = 2;
  localparam int VAL_BEATS = 3;
  localparam int VAL_OUT_SYM = 4;
  localparam int VAL_NEXT_VALID = 5;
  localparam int VAL_NEXT_SYM = 6;
  localparam int VAL_FRAME_LEN = 7;
  localparam int VAL_ARM = 8;
  localparam int VAL_ARM_SYM = 9;
  localparam int VAL_STATE = 10;
  localparam int VAL_LOCK = 11;
  localparam int VAL_HEADER = 12;
  localparam int VAL_FRAME_ID = 13;
  localparam int VAL_EVT = 14;
  localparam int VAL_W_HAT = 23;
  localparam int VAL_HEADER_VALID = 24;
  localparam int VAL_HEADER_CODE = 25;
  localparam int VAL_STEP = 26;
  localparam int VAL_LOSS_MARK = 27;
  localparam int VAL_CUT_MARK = 28;

  // items pair up in the same clock
  localparam longint SLACK_CLOCKS = 0;

  // sequences compared in order, one per event and one per status field
  localparam int SEQS = EVENTS + 4;
  typedef struct {
    longint clock;
    longint word;
    int value;
  } item_t;

  string seq_names[SEQS] = '{
      "frame_ok",
      "uw_miss",
      "slip",
      "slip_drop",
      "hdr_fail",
      "hdr_mismatch",
      "lock_gain",
      "lock_loss",
      "cut",
      "state",
      "lock",
      "last_header",
      "frame_id"
  };

  longint checked;
  longint mismatches;
  longint clock;
  longint words;
  item_t model_items[SEQS][$];
  item_t dut_items[SEQS][$];
  int model_last[SEQS];
  int dut_last[SEQS];

  bit [511:0] want_pts;
  bit [103:0] want_tags;
  longint want[29];
  bit started;
  bit trace;

  initial trace = $test$plusargs("sync_trace");

  function automatic void mismatch(string detail);
    mismatches++;
    if (mismatches <= 8) $display("%s model: mismatch %0d: %s", NAME, mismatches, detail);
  endfunction

  longint extra_checked;
  longint extra_mismatches;

  function automatic void extra_mismatch(string detail);
    extra_mismatches++;
    mismatches++;
    if (extra_mismatches <= 8)
      $display("%s model: estimate or flywheel mismatch %0d: %s", NAME, extra_mismatches, detail);
  endfunction

  function automatic bit near(item_t a, item_t b);
    return (a.clock - b.clock) ** 2 <= SLACK_CLOCKS ** 2;
  endfunction

  // pair the oldest items of both sides, and flag an item left alone past the slack
  function automatic void match(int k, bit flush_all);
    while (model_items[k].size() != 0 && dut_items[k].size() != 0) begin
      item_t m, d;
      m = model_items[k].pop_front();
      d = dut_items[k].pop_front();
      checked++;
      if (trace)
        $display(
            "%s pair %s: design %0d clock %0d word %0d, model %0d clock %0d word %0d",
            NAME,
            seq_names[k],
            d.value,
            d.clock,
            d.word,
            m.value,
            m.clock,
            m.word
        );
      if (m.value != d.value || !near(m, d))
        mismatch($sformatf(
                 "%s: design %0d at clock %0d word %0d, model %0d at clock %0d word %0d",
                 seq_names[k],
                 d.value,
                 d.clock,
                 d.word,
                 m.value,
                 m.clock,
                 m.word
                 ));
    end
    if (model_items[k].size() != 0) begin
      item_t m;
      m = model_items[k][0];
      if (flush_all || clock - m.clock > SLACK_CLOCKS) begin
        void'(model_items[k].pop_front());
        mismatch($sformatf(
                 "%s: model %0d at clock %0d word %0d, none from the design",
                 seq_names[k],
                 m.value,
                 m.clock,
                 m.word
                 ));
      end
    end
    if (dut_items[k].size() != 0) begin
      item_t d;
      d = dut_items[k][0];
      if (flush_all || clock - d.clock > SLACK_CLOCKS) begin
        void'(dut_items[k].pop_front());
        mismatch($sformatf(
                 "%s: design %0d at clock %0d word %0d, none from the model",
                 seq_names[k],
                 d.value,
                 d.clock,
                 d.word
                 ));
      end
    end
  endfunction

  function automatic void push(int k, bit from_model, int value);
    item_t it;
    it.clock = clock;
    it.word  = words;
    it.value = value;
    if (from_model) model_items[k].push_back(it);
    else dut_items[k].push_back(it);
  endfunction

  // at the end of a run every item must have found its partner
  function automatic void report();
    for (int k = 0; k < SEQS; k++) match(k, 1'b1);
    $display("boundary %-8s %0d outputs checked, %0d mismatches", NAME, checked, mismatches);
    $display("boundary %-8s %0d estimate and flywheel outputs checked, %0d mismatches", NAME,
             extra_checked, extra_mismatches);
  endfunction

  always @(posedge i_clk) begin
    longint banks[12];
    int dut_evt[EVENTS];
    int dut_stat[4];
    bit ok;

    // design outputs of this clock against the model's registers of the clock before
    if (i_rst_n && started) begin
      if (want[VAL_VALID] != 0 || i_out_valid) begin
        bit [511:0] mask;
        mask = WORD_PTS == GW_WORD_PTS ? '1 : {256'h0, {256{1'b1}}};
        checked++;
        ok = i_out_valid == (want[VAL_VALID] != 0);
        if (ok && i_out_valid)
          ok = (512'(i_out_pts) & mask) == (want_pts & mask) && i_out_freq == want[VAL_FREQ]
              && i_out_step == STEP_W'(want[VAL_STEP]) && i_out_flush == want[VAL_FLUSH] && i_out_sym == want[VAL_OUT_SYM];
        if (ok)
          ok = i_out_loss_mark == (want[VAL_LOSS_MARK] != 0)
              && i_out_cut_mark == (want[VAL_CUT_MARK] != 0);
        if (!ok)
          mismatch($sformatf(
                   "clock %0d word %0d valid %0d/%0d freq %h/%h step %h/%h flush %h/%h out_sym %0d/%0d loss %0d%0d/%0d%0d",
                   clock,
                   words,
                   i_out_valid,
                   want[VAL_VALID],
                   i_out_freq,
                   want[VAL_FREQ],
                   i_out_step,
                   STEP_W'(want[VAL_STEP]),
                   i_out_flush,
                   want[VAL_FLUSH],
                   i_out_sym,
                   want[VAL_OUT_SYM],
                   i_out_loss_mark,
                   i_out_cut_mark,
                   want[VAL_LOSS_MARK],
                   want[VAL_CUT_MARK]
                   ));
        if (i_out_valid && want[VAL_VALID] != 0) begin
          checked++;
          if (104'(i_out_tags) != want_tags || i_out_beats != want[VAL_BEATS])
            mismatch($sformatf(
                     "clock %0d output word tags %h beats %0d, model %h beats %0d",
                     clock,
                     104'(i_out_tags),
                     i_out_beats,
                     want_tags,
                     want[VAL_BEATS]
                     ));
        end
      end

      // frequency estimate and the sliced header codeword inside the unit
      extra_checked++;
      if (i_w_hat != 16'(want[VAL_W_HAT]) || i_header_valid != (want[VAL_HEADER_VALID] != 0)
          || (i_header_valid && i_header_code != 24'(want[VAL_HEADER_CODE])))
        extra_mismatch($sformatf(
                       "clock %0d w_hat %h header %0d %h, model w_hat %h header %0d %h",
                       clock,
                       i_w_hat,
                       i_header_valid,
                       i_header_code,
                       want[VAL_W_HAT],
                       want[VAL_HEADER_VALID],
                       want[VAL_HEADER_CODE]
                       ));

      // the next start and the frame length are registered
      if (trace && (i_next_valid || want[VAL_NEXT_VALID] != 0 || i_arm))
        $display(
            "%s flywheel clock %0d next %0d %0d len %0d arm %0d, model next %0d %0d len %0d",
            NAME,
            clock,
            i_next_valid,
            i_next_sym,
            i_frame_len,
            i_arm,
            want[VAL_NEXT_VALID],
            want[VAL_NEXT_SYM],
            want[VAL_FRAME_LEN]
        );
      extra_checked++;
      if (i_next_valid != (want[VAL_NEXT_VALID] != 0) || (i_next_valid
          && i_next_sym != want[VAL_NEXT_SYM]) || i_frame_len != want[VAL_FRAME_LEN])
        extra_mismatch($sformatf(
                       "clock %0d next %0d sym %0d frame_len %0d, model next %0d sym %0d frame_len %0d",
                       clock,
                       i_next_valid,
                       i_next_sym,
                       i_frame_len,
                       want[VAL_NEXT_VALID],
                       want[VAL_NEXT_SYM],
                       want[VAL_FRAME_LEN]
                       ));

      // events and status changes as ordered sequences
      dut_evt = '{
          int'(i_evt.frame_ok),
          int'(i_evt.uw_miss),
          int'(i_evt.slip),
          int'(i_evt.slip_drop),
          int'(i_evt.hdr_fail),
          int'(i_evt.hdr_mismatch),
          int'(i_evt.lock_gain),
          int'(i_evt.lock_loss),
          int'(i_evt.cut)
      };
      dut_stat = '{
          int'(i_stat.state),
          int'(i_stat.lock),
          int'(i_stat.last_header),
          int'(i_stat.frame_id)
      };
      for (int e = 0; e < EVENTS; e++) begin
        for (int i = 0; i < dut_evt[e]; i++) push(e, 1'b0, 1);
        for (int i = 0; i < int'(want[VAL_EVT+e]); i++) push(e, 1'b1, 1);
      end
      for (int f = 0; f < 4; f++) begin
        if (dut_stat[f] != dut_last[f]) push(EVENTS + f, 1'b0, dut_stat[f]);
        if (int'(want[VAL_STATE+f]) != model_last[f])
          push(EVENTS + f, 1'b1, int'(want[VAL_STATE+f]));
        dut_last[f]   = dut_stat[f];
        model_last[f] = int'(want[VAL_STATE+f]);
      end
      for (int k = 0; k < SEQS; k++) match(k, 1'b0);
    end

    // the model takes this clock's inputs
    for (int k = 0; k < 2; k++) begin
      banks[6*k]   = longint'(i_frame_cfg[k].uw_len);
      banks[6*k+1] = longint'(i_frame_cfg[k].uw);
      banks[6*k+2] = longint'(i_frame_cfg[k].data_len);
      banks[6*k+3] = longint'(i_frame_cfg[k].pilot_en);
      banks[6*k+4] = longint'(i_frame_cfg[k].pilot_code);
      banks[6*k+5] = longint'(i_frame_cfg[k].modulation);
    end
    void'(rdm_dpi_sync(
        INSTANCE,
        int'(i_rst_n),
        36'(i_cfg),
        banks,
        int'(i_bank),
        int'(i_dropout.start),
        int'(i_dropout.active),
        int'(i_cut),
        int'(i_arm_hold),
        int'(i_timing_lock),
        int'(i_valid),
        512'(i_pts),
        WORD_PTS,
        int'(i_flush),
        int'(i_freq),
        longint'(i_step),
        want_pts,
        want_tags,
        want
    ));
    // the arm strobe and its start are combinational, so they belong to this clock's call
    if (i_rst_n && started) begin
      extra_checked++;
      if (i_arm != (want[VAL_ARM] != 0) || (i_arm && i_arm_sym != want[VAL_ARM_SYM]))
        extra_mismatch($sformatf(
                       "clock %0d arm %0d sym %0d, model arm %0d sym %0d",
                       clock,
                       i_arm,
                       i_arm_sym,
                       want[VAL_ARM],
                       want[VAL_ARM_SYM]
                       ));
    end
    if (!i_rst_n) begin
      started = 1'b1;
      for (int k = 0; k < SEQS; k++) begin
        model_items[k].delete();
        dut_items[k].delete();
      end
      for (int f = 0; f < 4; f++) begin
        model_last[f] = 0;
        dut_last[f]   = 0;
      end
    end else begin
      clock++;
      if (i_valid) words++;
    end
  end

endmodule
