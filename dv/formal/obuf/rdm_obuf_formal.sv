module rdm_obuf_formal
  import rdm_pkg::*;
#(
    parameter int DROPOUT_WAIT = 4,
    parameter int ROWS = 4,
    parameter int BANK_ROWS = 256,
    parameter int STALL_BOUND = 6,
    parameter bit PADS = 1'b0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input beat_info_t i_info,
    input dropout_t   i_dropout,
    input logic       i_tready
);

  // payload fields: {count, abort, last, one, sequence}, checked against the sideband on the
  // port; the set bit tells a stored beat from the zero beats of a pad record
  localparam int SEQ_W = 9;
  localparam int MARK_BIT = SEQ_W;
  localparam int LAST_BIT = SEQ_W + 1;
  localparam int ABORT_BIT = SEQ_W + 2;
  localparam int DATA_W = SEQ_W + 3 + SYM_CNT_W;
  localparam int WAIT_W = $clog2(DROPOUT_WAIT + 1);
  localparam logic [WAIT_W-1:0] WAIT_DONE = WAIT_W'(DROPOUT_WAIT);
  localparam logic [SYM_CNT_W-1:0] PAD_COUNT = SYM_CNT_W'(WORD_SYMS);
  localparam int USED_W = $clog2(ROWS) + 1;
  localparam int LEFT_W = BEATS_W + 1;
  localparam int COUNT_W = 16;
  localparam logic [LEFT_W-1:0] ONE_BEAT = LEFT_W'(1);

  logic                     tvalid;
  logic       [TDATA_W-1:0] tdata;
  logic       [TUSER_W-1:0] tuser;
  logic                     tlast;
  obuf_stat_t               stat;
  obuf_evt_t                evt;
  logic       [ DATA_W-1:0] data;
  rdm_obuf #(
      .DATA_W      (DATA_W),
      .DROPOUT_WAIT(DROPOUT_WAIT),
      .ROWS        (ROWS),
      .BANK_ROWS   (BANK_ROWS)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_dropout(i_dropout),
      .i_valid  (i_valid),
      .i_data   (data),
      .i_info   (i_info),
      .i_layout ('0),
      .o_tvalid (tvalid),
      .i_tready (i_tready),
      .o_tdata  (tdata),
      .o_tuser  (tuser),
      .o_tlast  (tlast),
      .o_stat   (stat),
      .o_evt    (evt)
  );

  // reference model of the admission rules
  logic                  open_r;
  logic [FRAME_ID_W-1:0] open_id_r;
  logic [    LEFT_W-1:0] left_r;
  logic [    USED_W-1:0] rows_left_r;
  logic                  in_slot_r;
  logic [    USED_W-1:0] used_r;
  logic                  out_slot_r;
  logic [   COUNT_W-1:0] in_count_r;
  logic [   COUNT_W-1:0] out_count_r;
  logic [   COUNT_W-1:0] frames_closed_r;
  logic [   COUNT_W-1:0] frames_out_r;

  logic [    WAIT_W-1:0] dropout_wait_r;
  logic                  close_any;
  logic [    LEFT_W-1:0] declared;
  logic [    LEFT_W-1:0] need;
  logic                  admit;
  logic                  cont;
  logic                  store;
  logic [    LEFT_W-1:0] left_now;
  logic [    USED_W-1:0] rows_now;
  logic                  ends;
  logic                  cut;
  logic                  handshake;
  logic                  row_leave;
  logic [    USED_W-1:0] release_rows;
  logic [    USED_W-1:0] release_close;

  assign declared = (i_info.beats == '0) ? LEFT_W'(1) : LEFT_W'(i_info.beats);
  assign need = (declared + 1'b1) >> 1;
  assign close_any = open_r && (i_valid ? i_info.first : dropout_wait_r == WAIT_DONE);

  assign admit = i_valid && i_info.first && LEFT_W'(used_r) + need <= LEFT_W'(unsigned'(ROWS));
  assign cont = i_valid && !i_info.first && open_r && i_info.frame_id == open_id_r;
  assign store = admit || cont;
  assign left_now = admit ? declared : left_r;
  assign rows_now = (admit ? USED_W'(need) : rows_left_r) - USED_W'(admit || !in_slot_r);
  assign ends = i_info.last || left_now == ONE_BEAT;
  assign cut = i_info.last && i_info.aborted && (left_now != ONE_BEAT || i_info.count == '0);
  assign release_rows = (store && ends) ? rows_now : '0;

  // a close without a last beat stores a pad record in the next slot and returns the rest
  assign release_close = !close_any ? '0 : in_slot_r ? rows_left_r : rows_left_r - 1'b1;

  // A row leaves with the last beat of its slot 1 or with tlast. The zero beats of a pad record
  // carry no mark, and only the last of them ends its slot.
  assign handshake = tvalid && i_tready;
  assign row_leave = handshake && (tlast || (out_slot_r && tdata[MARK_BIT]));

  assign data = {
    i_info.count, ends && (i_info.aborted || !i_info.last), ends, 1'b1, in_count_r[SEQ_W-1:0]
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r          <= 1'b0;
      open_id_r       <= '0;
      left_r          <= '0;
      rows_left_r     <= '0;
      in_slot_r       <= 1'b0;
      used_r          <= '0;
      out_slot_r      <= 1'b0;
      in_count_r      <= '0;
      out_count_r     <= '0;
      frames_closed_r <= '0;
      frames_out_r    <= '0;
      dropout_wait_r  <= '0;
    end else begin
      if (i_dropout.start) begin
        dropout_wait_r <= WAIT_W'(1);
      end else if (!i_dropout.active) begin
        dropout_wait_r <= '0;
      end else if (dropout_wait_r != WAIT_DONE) begin
        dropout_wait_r <= dropout_wait_r + 1'b1;
      end
      if (close_any) begin
        open_r      <= 1'b0;
        rows_left_r <= '0;
        in_slot_r   <= 1'b0;
      end
      if (store) begin
        open_r      <= !ends;
        open_id_r   <= i_info.frame_id;
        left_r      <= left_now - 1'b1;
        rows_left_r <= ends ? '0 : rows_now;
        in_slot_r   <= !ends && !(in_slot_r && !admit);
        in_count_r  <= in_count_r + COUNT_W'(!cut);
      end
      if (store && ends) frames_closed_r <= frames_closed_r + 1'b1;
      used_r <= used_r + (admit ? USED_W'(need) : '0) - release_close - release_rows
          - USED_W'(row_leave);
      if (handshake) begin
        out_slot_r  <= !tlast && (out_slot_r != tdata[MARK_BIT]);
        out_count_r <= out_count_r + COUNT_W'(tdata[MARK_BIT]);
      end
      if (handshake && tlast) frames_out_r <= frames_out_r + 1'b1;
    end
  end

  // port history for the hold rule and the progress bound
  logic                     beat_r;
  logic                     stall_r;
  logic [TDATA_W+TUSER_W:0] word_r;
  logic [              3:0] wait_r;
  logic                     waiting;
  logic                     init_r = 1'b1;

  assign waiting = frames_closed_r != frames_out_r && i_tready && !handshake;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    beat_r  <= i_rst_n && i_valid;
    stall_r <= i_rst_n && tvalid && !i_tready;
    word_r  <= {tdata, tuser, tlast};
    if (!i_rst_n || !waiting) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

`ifdef FORMAL
  // environment: reset first; without PADS whole frames only and no dropout
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_dropout.start) assume (i_dropout.active);
    if (!PADS) begin
      if (i_valid && i_info.first) assume (!open_r);
      if (store) assume (!cut);
      assume (!i_dropout.active);
    end
  end

`ifdef FORMAL_PROGRESS
  // a unique word and a header always separate two frames at the input
  always_comb begin
    if (i_valid && i_info.first) assume (!beat_r);
    if (i_rst_n && !init_r) assert (wait_r < STALL_BOUND);
  end
`else
  always_comb begin
    if (i_rst_n && !init_r) begin
      // stored beats leave in order, once each, with their own sideband
      if (handshake && tdata[MARK_BIT]) assert (tdata[SEQ_W-1:0] == out_count_r[SEQ_W-1:0]);
      if (handshake && tdata[MARK_BIT]) assert (out_count_r != in_count_r);
      if (handshake && tdata[MARK_BIT]) assert (tlast == tdata[LAST_BIT]);
      if (handshake && tdata[MARK_BIT]) begin
        assert (tuser == {tdata[ABORT_BIT], tdata[DATA_W-1-:SYM_CNT_W]});
      end
      assert (tdata[TDATA_W-1:DATA_W] == '0);

      // a pad beat is zero with count 8, and only its last has tlast and the abort bit
      if (handshake && !tdata[MARK_BIT]) assert (PADS && tdata == '0);
      if (handshake && !tdata[MARK_BIT]) assert (tuser == {tlast, PAD_COUNT});

      // rows are reserved and returned as the specification counts them
      assert (stat.level == BEATS_W'({used_r, 1'b0}));

      // valid and payload held under backpressure
      if (stall_r) assert (tvalid && {tdata, tuser, tlast} == word_r);
    end
  end
`endif
`else
  a_env_start :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_dropout.start |-> i_dropout.active);

  a_env_first :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !PADS && i_valid && i_info.first |-> !open_r);

  a_env_gap :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_info.first |-> !beat_r);

  a_env_no_cut :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !PADS && store |-> !cut);

  a_env_no_dropout :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !PADS |-> !i_dropout.active);

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake && tdata[MARK_BIT] |-> tdata[SEQ_W-1:0] == out_count_r[SEQ_W-1:0]);

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake && tdata[MARK_BIT] |-> out_count_r != in_count_r);

  a_sideband :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake && tdata[MARK_BIT] |-> tlast == tdata[LAST_BIT]
        && tuser == {tdata[ABORT_BIT], tdata[DATA_W-1-:SYM_CNT_W]});

  a_zero_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tdata[TDATA_W-1:DATA_W] == '0);

  a_pad_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake && !tdata[MARK_BIT] |-> PADS && tdata == '0 && tuser == {tlast, PAD_COUNT});

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat.level == BEATS_W'({used_r, 1'b0}));

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tvalid && !i_tready |=> tvalid && $stable(
      {tdata, tuser, tlast}
  ));

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || PADS)
    waiting [* STALL_BOUND-1] |=> !waiting);
`endif

endmodule
