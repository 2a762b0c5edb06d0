module rdm_obuf
  import rdm_pkg::*;
#(
    parameter int DATA_W = TDATA_W,
    parameter int DROPOUT_WAIT = 1024,
    parameter int ROWS = GW_OBUF_ROWS,
    parameter int BANK_ROWS = 256
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  dropout_t                    i_dropout,
    input  logic                        i_valid,
    input  logic          [ DATA_W-1:0] i_data,
    input  beat_info_t                  i_info,
    input  frame_layout_t               i_layout,
    output logic                        o_tvalid,
    input  logic                        i_tready,
    output logic          [TDATA_W-1:0] o_tdata,
    output logic          [TUSER_W-1:0] o_tuser,
    output logic                        o_tlast,
    output obuf_stat_t                  o_stat,
    output obuf_evt_t                   o_evt
);

  localparam int ROW_AW = $clog2(ROWS);
  localparam int USED_W = $clog2(ROWS + 1);
  localparam int NEED_W = BEATS_W + 1;
  localparam int SUM_W = (NEED_W > USED_W ? NEED_W : USED_W) + 1;
  localparam int LEFT_W = BEATS_W + 1;
  localparam int QROWS = 3;
  localparam int QPTR_W = 2;
  localparam int WAIT_W = $clog2(DROPOUT_WAIT + 1);
  localparam logic [SUM_W-1:0] ROWS_LIMIT = SUM_W'(ROWS);
  localparam logic [ROW_AW:0] ROWS_WRAP = (ROW_AW + 1)'(ROWS);
  localparam logic [QPTR_W-1:0] QROWS_LIMIT = QPTR_W'(QROWS);
  localparam logic [QPTR_W-1:0] QPTR_LAST = QPTR_W'(QROWS - 1);
  localparam logic [WAIT_W-1:0] WAIT_DONE = WAIT_W'(DROPOUT_WAIT);
  localparam logic [DATA_LEN_W-1:0] FULL_WORD = DATA_LEN_W'(WORD_SYMS);
  localparam logic [LEFT_W-1:0] ONE_BEAT = LEFT_W'(1);

  // place of a beat in the frame layout, kept so that zero beats carry the counts of the
  // beats they stand for
  typedef struct packed {
    logic [2:0]            first_lane;
    logic [2:0]            lane;
    logic [SEGMENT_W-1:0]  segment;
    logic [SEGMENT_W-1:0]  segment_left;
    logic [DATA_LEN_W-1:0] data_left;
  } walk_t;

  localparam int WALK_W = $bits(walk_t);

  // A pad record stands for its count of zero beats, the last with tlast and the abort flag.
  // Its payload carries that count and the layout position, so it is at least that wide.
  localparam int PAYLOAD_W = DATA_W > LEFT_W + WALK_W ? DATA_W : LEFT_W + WALK_W;

  typedef struct packed {
    logic [PAYLOAD_W-1:0] data;
    logic [SYM_CNT_W-1:0] count;
    logic                 last;
    logic                 aborted;
    logic                 pad;
  } beat_t;

  localparam int BEAT_W = $bits(beat_t);
  localparam int RAM_W = 2 * BEAT_W;

  function automatic walk_t walk_start(input frame_layout_t layout);
    walk_t walk;
    walk.first_lane = layout.lane;
    walk.lane = layout.lane;
    walk.segment = layout.segment;
    walk.segment_left = layout.segment;
    walk.data_left = layout.data_len;
    return walk;
  endfunction

  // the first lane only matters for the next segment
  /* verilator lint_off UNUSEDSIGNAL */
  // A layout used up before the reserved beats can only come from a beat count that does
  // not match the layout, and its remaining zero beats then carry 8.
  function automatic logic [SYM_CNT_W-1:0] walk_count(input walk_t walk);
    logic [DATA_LEN_W-1:0] count;
    count = FULL_WORD - DATA_LEN_W'(walk.lane);
    if (walk.segment != '0 && DATA_LEN_W'(walk.segment_left) < count) begin
      count = DATA_LEN_W'(walk.segment_left);
    end
    if (walk.data_left < count) count = walk.data_left;
    if (count == '0) count = FULL_WORD;
    return SYM_CNT_W'(count);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic walk_t walk_next(input walk_t walk);
    walk_t next;
    logic [SYM_CNT_W-1:0] count;
    count = walk_count(walk);
    next = walk;
    next.lane = '0;
    next.data_left = (walk.data_left > DATA_LEN_W'(count)) ? walk.data_left - DATA_LEN_W'(count)
        : '0;
    if (walk.segment != '0) begin
      if (walk.segment_left > SEGMENT_W'(count)) begin
        next.segment_left = walk.segment_left - SEGMENT_W'(count);
      end else begin
        next.segment_left = walk.segment;
        next.lane = walk.first_lane;
      end
    end
    return next;
  endfunction

  typedef struct packed {
    beat_t odd;
    beat_t even;
  } row_t;

  // row pointers wrap at ROWS, which need not be a power of two
  function automatic logic [ROW_AW-1:0] row_add(input logic [ROW_AW-1:0] ptr,
                                                input logic [1:0] step);
    logic [ROW_AW:0] sum;
    sum = (ROW_AW + 1)'(ptr) + (ROW_AW + 1)'(step);
    if (sum >= ROWS_WRAP) sum = sum - ROWS_WRAP;
    return sum[ROW_AW-1:0];
  endfunction

  function automatic beat_t pad_beat(input logic [LEFT_W-1:0] beats, input walk_t walk);
    beat_t b;
    b = '0;
    b.data[LEFT_W-1:0] = beats;
    b.data[LEFT_W+:WALK_W] = walk;
    b.count = walk_count(walk);
    b.last = 1'b1;
    b.aborted = 1'b1;
    b.pad = 1'b1;
    return b;
  endfunction

  // open frame
  logic                   open_r;
  logic  [FRAME_ID_W-1:0] open_id_r;
  logic  [    LEFT_W-1:0] beats_left_r;
  logic  [    USED_W-1:0] rows_left_r;
  logic  [    USED_W-1:0] used_r;
  logic                   half_r;
  beat_t                  stage_r;
  walk_t                  walk_r;

  // dropout wait
  logic  [    WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (i_dropout.start) begin
      wait_r <= WAIT_W'(1);
    end else if (!i_dropout.active) begin
      wait_r <= '0;
    end else if (wait_r != WAIT_DONE) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // close of the open frame without its last beat
  logic close_stale;
  logic close_wait;
  logic close_any;

  assign close_stale = i_valid & i_info.first & open_r;
  assign close_wait  = ~i_valid & open_r & (wait_r == WAIT_DONE);
  assign close_any   = close_stale | close_wait;

  // admission and storing of the input beat
  logic  [LEFT_W-1:0] declared;
  logic  [NEED_W-1:0] need;
  logic               fits;
  logic               admit;
  logic               drop;
  logic               cont;
  logic               store;
  logic  [LEFT_W-1:0] left_now;
  logic               cut;
  logic               ends;
  walk_t              walk_now;
  beat_t              in_beat;

  assign declared = (i_info.beats == '0) ? LEFT_W'(1) : LEFT_W'(i_info.beats);
  assign need = (declared + 1'b1) >> 1;
  assign fits = (SUM_W'(used_r) + SUM_W'(need)) <= ROWS_LIMIT;
  assign admit = i_valid & i_info.first & fits;
  assign drop = i_valid & i_info.first & ~fits;
  assign cont = i_valid & ~i_info.first & open_r & (i_info.frame_id == open_id_r);
  assign store = admit | cont;
  assign left_now = admit ? declared : beats_left_r;
  assign walk_now = admit ? walk_start(i_layout) : walk_r;

  // an aborted last beat short of the reservation, or one with no symbols, becomes a pad
  assign cut = i_info.last & i_info.aborted & ((left_now != ONE_BEAT) | (i_info.count == '0));
  assign ends = i_info.last | (left_now == ONE_BEAT);

  always_comb begin
    if (cut) begin
      in_beat = pad_beat(left_now, walk_now);
    end else begin
      in_beat.data = '0;
      in_beat.data[DATA_W-1:0] = i_data;
      in_beat.count = i_info.count;
      in_beat.last = ends;
      in_beat.aborted = ends & ((i_info.last & i_info.aborted) | ~i_info.last);
      in_beat.pad = 1'b0;
    end
  end

  // row assembly, the close record first and the input beat after it
  logic              close_row;
  row_t              close_row_data;
  logic              half_mid;
  logic              in_row;
  row_t              in_row_data;
  logic              half_nxt;
  logic [USED_W-1:0] release_close;
  logic [USED_W-1:0] release_in;
  logic [USED_W-1:0] rows_left_nxt;
  logic              row_pop;

  assign close_row = close_any;
  assign close_row_data = half_r ?
      '{odd: pad_beat(beats_left_r, walk_r), even: stage_r}
      : '{odd: pad_beat(beats_left_r, walk_r), even: pad_beat(beats_left_r, walk_r)};
  assign release_close = half_r ? rows_left_r : rows_left_r - 1'b1;
  assign half_mid = half_r & ~close_any;

  assign in_row = store & (half_mid | in_beat.last);
  assign in_row_data = half_mid ?
      '{odd: in_beat, even: stage_r} :
      '{odd: in_beat, even: in_beat};
  assign half_nxt = store ? ~in_row : half_mid;

  always_comb begin
    logic [USED_W-1:0] left;
    left = admit ? USED_W'(need) : rows_left_r;
    if (store && !half_mid) begin
      left = left - 1'b1;
    end
    release_in = (store && in_beat.last) ? left : '0;
    if (store) begin
      rows_left_nxt = in_beat.last ? '0 : left;
    end else begin
      rows_left_nxt = close_any ? '0 : rows_left_r;
    end
  end

  // write queue of two rows, one written per clock
  localparam logic [1:0] WQ_LIMIT = 2'd2;

  row_t [       1:0] wq_row_r;
  logic [ROW_AW-1:0] wq_addr_r    [2];
  logic [       1:0] wq_count_r;
  logic [       1:0] wq_count_nxt;
  logic [ROW_AW-1:0] wr_ptr_r;
  logic              wq_pop;
  logic [       1:0] wq_push;

  assign wq_push = 2'(close_row) + 2'(in_row);
  assign wq_pop = wq_count_r != '0;
  assign wq_count_nxt = wq_count_r - 2'(wq_pop) + wq_push;

  always_ff @(posedge i_clk) begin
    logic base;
    if (store && !half_mid) begin
      stage_r <= in_beat;
    end
    if (store && !cut) begin
      walk_r <= walk_next(walk_now);
    end
    // the queue is popped whenever it holds a row, so two rows leave one after the pop
    base = wq_count_r[1];
    if (wq_pop) begin
      wq_row_r[0]  <= wq_row_r[1];
      wq_addr_r[0] <= wq_addr_r[1];
    end
    if (close_row) begin
      wq_row_r[base]  <= close_row_data;
      wq_addr_r[base] <= wr_ptr_r;
    end
    if (in_row) begin
      wq_row_r[base|close_row]  <= in_row_data;
      wq_addr_r[base|close_row] <= row_add(wr_ptr_r, 2'(close_row));
    end
  end

  // ram port, writes first
  logic              rd_issue;
  logic              rd_inflight_r;
  logic [ROW_AW-1:0] rd_ptr_r;
  logic [USED_W-1:0] rows_avail_r;
  logic [QPTR_W-1:0] q_count_r;
  logic [QPTR_W-1:0] q_count_nxt;
  logic              ram_en;
  logic [ROW_AW-1:0] ram_addr;
  logic [ RAM_W-1:0] ram_rdata;

  assign rd_issue = ~wq_pop & (rows_avail_r != '0)
      & ((q_count_r + QPTR_W'(rd_inflight_r)) < QROWS_LIMIT);
  assign ram_en = wq_pop | rd_issue;
  assign ram_addr = wq_pop ? wq_addr_r[0] : rd_ptr_r;

  // Rows past BANK_ROWS go to a second, shallower RAM, so that a depth such as 320 takes
  // one 256-row and one 64-row macro instead of two 256-row ones.
  if (ROWS > BANK_ROWS) begin : g_banks
    localparam int HIGH_ROWS = ROWS - BANK_ROWS;
    localparam int BANK_AW = $clog2(BANK_ROWS);

    // the RAM wrapper takes at least two rows, which only the proofs' one-row bank needs
    localparam int HIGH_DEPTH = HIGH_ROWS < 2 ? 2 : HIGH_ROWS;
    localparam int HIGH_AW = $clog2(HIGH_DEPTH);
    localparam logic [ROW_AW-2:0] HIGH_LIMIT = (ROW_AW - 1)'(HIGH_ROWS);

    logic             high;
    logic             high_r;
    logic [RAM_W-1:0] low_rdata;
    logic [RAM_W-1:0] high_rdata;

    assign high = ram_addr[ROW_AW-1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        high_r <= 1'b0;
      end else if (ram_en && !wq_pop) begin
        high_r <= high;
      end
    end

    rdm_ram_1p #(
        .DEPTH(BANK_ROWS),
        .WIDTH(RAM_W)
    ) u_ram_low (
        .i_clk  (i_clk),
        .i_en   (ram_en & ~high),
        .i_we   (wq_pop),
        .i_addr (ram_addr[BANK_AW-1:0]),
        .i_wdata(wq_row_r[0]),
        .o_rdata(low_rdata)
    );

    rdm_ram_1p #(
        .DEPTH(HIGH_DEPTH),
        .WIDTH(RAM_W)
    ) u_ram_high (
        .i_clk  (i_clk),
        .i_en   (ram_en & high),
        .i_we   (wq_pop),
        .i_addr (ram_addr[HIGH_AW-1:0]),
        .i_wdata(wq_row_r[0]),
        .o_rdata(high_rdata)
    );

    assign ram_rdata = high_r ? high_rdata : low_rdata;

    if (2 ** BANK_AW != BANK_ROWS || ROWS > 2 * BANK_ROWS) begin : g_bank_check
      $error("rdm_obuf: BANK_ROWS must be a power of two and ROWS within two banks");
    end
  end else begin : g_bank
    rdm_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (wq_pop),
        .i_addr (ram_addr),
        .i_wdata(wq_row_r[0]),
        .o_rdata(ram_rdata)
    );
  end

  // output queue of rows
  row_t  [    QROWS-1:0] q_row_r;
  row_t                  head_row;
  logic  [   QPTR_W-1:0] q_head_r;
  logic  [   QPTR_W-1:0] q_tail_r;
  logic                  slot_r;
  beat_t                 head_beat;
  logic  [   LEFT_W-1:0] pad_sent_r;
  walk_t                 pad_walk_r;
  logic  [SYM_CNT_W-1:0] pad_count_r;
  walk_t                 pad_walk;
  logic  [SYM_CNT_W-1:0] pad_count;
  logic                  pad_final;
  logic                  beat_done;
  logic                  handshake;

  function automatic logic [QPTR_W-1:0] next_qptr(input logic [QPTR_W-1:0] ptr);
    return (ptr == QPTR_LAST) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    head_row = q_row_r[0];
    for (int k = 1; k < QROWS; k++) begin
      if (q_head_r == k[QPTR_W-1:0]) head_row = q_row_r[k];
    end
  end

  assign head_beat = slot_r ? head_row.odd : head_row.even;
  assign pad_final = (pad_sent_r + 1'b1) >= head_beat.data[LEFT_W-1:0];

  // zero beats after the first of a pad record
  assign pad_walk  = (pad_sent_r == '0) ? head_beat.data[LEFT_W+:WALK_W] : pad_walk_r;
  assign pad_count = (pad_sent_r == '0) ? head_beat.count : pad_count_r;

  always_ff @(posedge i_clk) begin
    if (handshake && head_beat.pad && !pad_final) begin
      pad_walk_r  <= walk_next(pad_walk);
      pad_count_r <= walk_count(walk_next(pad_walk));
    end
  end
  assign o_tvalid = i_rst_n & (q_count_r != '0);
  assign handshake = o_tvalid & i_tready;
  assign beat_done = handshake & (~head_beat.pad | pad_final);
  assign row_pop = beat_done & (slot_r | head_beat.last);
  assign q_count_nxt = q_count_r + QPTR_W'(rd_inflight_r) - QPTR_W'(row_pop);

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < QROWS; k++) begin
      if (rd_inflight_r && q_tail_r == k[QPTR_W-1:0]) q_row_r[k] <= ram_rdata;
    end
  end

  always_comb begin
    o_tdata = '0;
    if (head_beat.pad) begin
      o_tuser = {pad_final, pad_count};
      o_tlast = pad_final;
    end else begin
      o_tdata[DATA_W-1:0] = head_beat.data[DATA_W-1:0];
      o_tuser = {head_beat.aborted, head_beat.count};
      o_tlast = head_beat.last;
    end
  end

  // control state
  logic drop_r;
  logic out_r;
  logic abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= 1'b0;
      open_id_r     <= '0;
      beats_left_r  <= '0;
      rows_left_r   <= '0;
      used_r        <= '0;
      half_r        <= 1'b0;
      wq_count_r    <= '0;
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      rows_avail_r  <= '0;
      rd_inflight_r <= 1'b0;
      q_count_r     <= '0;
      q_head_r      <= '0;
      q_tail_r      <= '0;
      slot_r        <= 1'b0;
      pad_sent_r    <= '0;
      drop_r        <= 1'b0;
      out_r         <= 1'b0;
      abort_r       <= 1'b0;
    end else begin
      if (store) begin
        open_r       <= ~in_beat.last;
        open_id_r    <= i_info.frame_id;
        beats_left_r <= left_now - 1'b1;
      end else if (close_any) begin
        open_r <= 1'b0;
      end
      rows_left_r <= rows_left_nxt;
      used_r        <= used_r + (admit ? USED_W'(need) : '0) - (close_any ? release_close : '0)
          - release_in - USED_W'(row_pop);
      half_r <= half_nxt;
      wq_count_r <= wq_count_nxt;
      wr_ptr_r <= row_add(wr_ptr_r, wq_push);
      rows_avail_r <= rows_avail_r + USED_W'(wq_pop) - USED_W'(rd_issue);
      rd_inflight_r <= rd_issue;
      q_count_r <= q_count_nxt;
      drop_r <= drop;
      out_r <= handshake & o_tlast;
      abort_r <= handshake & o_tlast & o_tuser[TUSER_W-1];
      if (rd_issue) begin
        rd_ptr_r <= row_add(rd_ptr_r, 2'd1);
      end
      if (rd_inflight_r) begin
        q_tail_r <= next_qptr(q_tail_r);
      end
      if (row_pop) begin
        q_head_r <= next_qptr(q_head_r);
      end
      if (beat_done) begin
        slot_r <= ~row_pop;
      end
      if (handshake) begin
        pad_sent_r <= beat_done ? '0 : pad_sent_r + 1'b1;
      end
    end
  end

  // level in beats, two per row
  logic [BEATS_W-1:0] level;

  if (2 * ROWS >= 2 ** BEATS_W) begin : g_level_check
    $error("rdm_obuf: 2 * ROWS does not fit the level field");
  end

  always_comb begin
    level = '0;
    level[USED_W:0] = {used_r, 1'b0};
  end

  assign o_stat.level = level;
  assign o_evt.frame_out = out_r;
  assign o_evt.frame_drop = drop_r;
  assign o_evt.frame_abort = abort_r;

`ifndef SYNTHESIS
  // every reserved row is somewhere between the admission and the port
  a_rows_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_r == rows_left_r + USED_W'(half_r) + USED_W'(wq_count_r) + rows_avail_r
        + USED_W'(rd_inflight_r) + USED_W'(q_count_r));

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SUM_W'(used_r) <= ROWS_LIMIT);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_inflight_r |-> q_count_r < QROWS_LIMIT);

  a_write_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count_nxt <= WQ_LIMIT);

  a_half_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) half_r |-> open_r);

  a_open_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> beats_left_r != '0);

  a_open_has_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r && !half_r |-> rows_left_r != '0);

  a_dropout_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_wait |=> !open_r);

  a_axi_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> o_tvalid);

  logic [TDATA_W+TUSER_W:0] port_word;

  assign port_word = {o_tdata, o_tuser, o_tlast};

  a_axi_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> $stable(
      port_word
  ));

  // a frame closed at the input leaves with tlast within TLAST_BOUND clocks of tready high
  localparam int TLAST_BOUND = 4096;

  logic [USED_W:0] closed_r;
  int              tail_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r  <= '0;
      tail_wait <= 0;
    end else begin
      closed_r <= closed_r + (USED_W + 1)'(close_any) + (USED_W + 1)'(store && in_beat.last)
          - (USED_W + 1)'(handshake && o_tlast);
      if ((handshake && o_tlast) || closed_r == '0) begin
        tail_wait <= 0;
      end else if (i_tready) begin
        tail_wait <= tail_wait + 1;
      end
    end
  end

  a_tlast_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_wait < TLAST_BOUND);

  // the second bank is addressed only below its own depth
  if (ROWS > BANK_ROWS) begin : g_bank_checks
    a_high_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_en && g_banks.high |-> ram_addr[ROW_AW-2:0] < g_banks.HIGH_LIMIT);
  end
`endif

endmodule
