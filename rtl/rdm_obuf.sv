module rdm_obuf
  import rdm_pkg::*;
#(
    parameter int DATA_W = TDATA_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic       [ DATA_W-1:0] i_data,
    input  beat_info_t               i_info,
    output logic                     o_tvalid,
    input  logic                     i_tready,
    output logic       [TDATA_W-1:0] o_tdata,
    output logic       [TUSER_W-1:0] o_tuser,
    output logic                     o_tlast,
    output obuf_stat_t               o_stat,
    output obuf_evt_t                o_evt
);

  localparam int ROWS = 256;
  localparam int ROW_AW = $clog2(ROWS);
  localparam int USED_W = ROW_AW + 1;
  localparam int NEED_W = USED_W + 1;
  localparam int QROWS = 3;
  localparam int QPTR_W = 2;
  localparam logic [USED_W:0] ROWS_LIMIT = (USED_W + 1)'(ROWS);
  localparam logic [QPTR_W-1:0] QROWS_LIMIT = QPTR_W'(QROWS);
  localparam logic [QPTR_W-1:0] QPTR_LAST = QPTR_W'(QROWS - 1);

  typedef struct packed {
    logic [DATA_W-1:0]    data;
    logic [SYM_CNT_W-1:0] count;
    logic                 last;
    logic                 aborted;
  } beat_t;

  localparam int BEAT_W = $bits(beat_t);
  localparam int RAM_W = 2 * BEAT_W;

  typedef struct packed {
    beat_t odd;
    beat_t even;
  } row_t;

  // beat to store
  beat_t in_beat;

  assign in_beat.data    = i_data;
  assign in_beat.count   = i_info.count;
  assign in_beat.last    = i_info.last;
  assign in_beat.aborted = i_info.last & i_info.aborted;

  // admission
  logic                  open_r;
  logic                  open_nxt;
  logic [FRAME_ID_W-1:0] open_id_r;
  logic [FRAME_ID_W-1:0] open_id_nxt;
  logic [    USED_W-1:0] rows_left_r;
  logic [    USED_W-1:0] rows_left_nxt;
  logic [    USED_W-1:0] rows_left_upd;
  logic [    USED_W-1:0] used_r;
  logic [    USED_W-1:0] used_nxt;
  logic [    NEED_W-1:0] need;
  logic                  is_first;
  logic                  fits;
  logic                  admit;
  logic                  drop;
  logic                  cont;
  logic                  store;
  logic                  row_start;
  logic                  row_done;
  logic                  closing;
  logic [    USED_W-1:0] release_rows;
  logic                  row_pop;

  assign need = (i_info.beats == '0) ? NEED_W'(1) : (i_info.beats >> 1) + NEED_W'(i_info.beats[0]);
  assign is_first = i_valid & i_info.first;
  assign fits = ({1'b0, used_r} + need) <= ROWS_LIMIT;
  assign admit = is_first & ~open_r & fits;
  assign drop = is_first & ~admit;

  // continuing beats of the open frame, bounded by its reservation
  logic half_r;
  logic half_nxt;
  logic stale_r;

  // a first beat while a frame is open means the open frame lost its tail, so it takes no more
  // beats, to avoid filling it with a later frame of the same id
  assign cont = i_valid & ~i_info.first & open_r & ~stale_r & (i_info.frame_id == open_id_r)
      & (half_r | (rows_left_r != '0));
  assign store = admit | cont;
  assign row_start = store & ~half_r;
  assign row_done = store & (half_r | i_info.last);
  assign closing = store & i_info.last;

  always_comb begin
    if (admit) begin
      rows_left_upd = USED_W'(need) - 1'b1;
    end else if (row_start) begin
      rows_left_upd = rows_left_r - 1'b1;
    end else begin
      rows_left_upd = rows_left_r;
    end
  end

  assign release_rows = closing ? rows_left_upd : '0;
  assign rows_left_nxt = closing ? '0 : rows_left_upd;
  assign used_nxt = used_r + (admit ? USED_W'(need) : '0) - release_rows - USED_W'(row_pop);
  assign half_nxt = store ? ~row_done : half_r;

  always_comb begin
    open_nxt    = open_r;
    open_id_nxt = open_id_r;
    if (admit) begin
      open_nxt    = ~i_info.last;
      open_id_nxt = i_info.frame_id;
    end else if (closing) begin
      open_nxt = 1'b0;
    end
  end

  // row assembly
  beat_t              stage_r;
  logic               wr_pend_r;
  logic  [ROW_AW-1:0] wr_ptr_r;
  logic  [ROW_AW-1:0] wr_addr_r;
  row_t               wr_row_r;

  always_ff @(posedge i_clk) begin
    if (row_start) begin
      stage_r <= in_beat;
    end
    if (row_done) begin
      wr_addr_r <= wr_ptr_r;
      if (half_r) begin
        wr_row_r <= '{odd: in_beat, even: stage_r};
      end else begin
        wr_row_r <= '{odd: in_beat, even: in_beat};
      end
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

  assign rd_issue = ~wr_pend_r & (rows_avail_r != '0)
      & ((q_count_r + QPTR_W'(rd_inflight_r)) < QROWS_LIMIT);
  assign ram_en = wr_pend_r | rd_issue;
  assign ram_addr = wr_pend_r ? wr_addr_r : rd_ptr_r;

  rdm_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(RAM_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (wr_pend_r),
      .i_addr (ram_addr),
      .i_wdata(wr_row_r),
      .o_rdata(ram_rdata)
  );

  // output queue of rows
  row_t  [ QROWS-1:0] q_row_r;
  row_t               head_row;
  logic  [QPTR_W-1:0] q_head_r;
  logic  [QPTR_W-1:0] q_tail_r;
  logic               slot_r;
  beat_t              head_beat;
  logic               handshake;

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
  assign o_tvalid = i_rst_n & (q_count_r != '0);
  assign handshake = o_tvalid & i_tready;
  assign row_pop = handshake & (slot_r | head_beat.last);
  assign q_count_nxt = q_count_r + QPTR_W'(rd_inflight_r) - QPTR_W'(row_pop);

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < QROWS; k++) begin
      if (rd_inflight_r && q_tail_r == k[QPTR_W-1:0]) q_row_r[k] <= ram_rdata;
    end
  end

  always_comb begin
    o_tdata = '0;
    o_tdata[DATA_W-1:0] = head_beat.data;
  end
  assign o_tuser = {head_beat.aborted, head_beat.count};
  assign o_tlast = head_beat.last;

  // control state
  logic drop_r;
  logic out_r;
  logic abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= 1'b0;
      open_id_r     <= '0;
      rows_left_r   <= '0;
      used_r        <= '0;
      half_r        <= 1'b0;
      stale_r       <= 1'b0;
      wr_pend_r     <= 1'b0;
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      rows_avail_r  <= '0;
      rd_inflight_r <= 1'b0;
      q_count_r     <= '0;
      q_head_r      <= '0;
      q_tail_r      <= '0;
      slot_r        <= 1'b0;
      drop_r        <= 1'b0;
      out_r         <= 1'b0;
      abort_r       <= 1'b0;
    end else begin
      open_r        <= open_nxt;
      open_id_r     <= open_id_nxt;
      rows_left_r   <= rows_left_nxt;
      used_r        <= used_nxt;
      half_r        <= half_nxt;
      stale_r       <= stale_r | (is_first & open_r);
      wr_pend_r     <= row_done;
      rows_avail_r  <= rows_avail_r + USED_W'(wr_pend_r) - USED_W'(rd_issue);
      rd_inflight_r <= rd_issue;
      q_count_r     <= q_count_nxt;
      drop_r        <= drop;
      out_r         <= handshake & head_beat.last;
      abort_r       <= handshake & head_beat.last & head_beat.aborted;
      if (row_done) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (rd_inflight_r) begin
        q_tail_r <= next_qptr(q_tail_r);
      end
      if (row_pop) begin
        q_head_r <= next_qptr(q_head_r);
      end
      if (handshake) begin
        slot_r <= ~row_pop;
      end
    end
  end

  assign o_stat.level = {used_r, 1'b0};
  assign o_evt.frame_out = out_r;
  assign o_evt.frame_drop = drop_r;
  assign o_evt.frame_abort = abort_r;

`ifndef SYNTHESIS
  // every reserved row is somewhere between the admission and the port
  a_rows_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_r == rows_left_r + USED_W'(half_r) + USED_W'(wr_pend_r) + rows_avail_r
        + USED_W'(rd_inflight_r) + USED_W'(q_count_r));

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) {1'b0, used_r} <= ROWS_LIMIT);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_inflight_r |-> q_count_r < QROWS_LIMIT);

  a_half_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) half_r |-> open_r);

  a_axi_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> o_tvalid);

  logic [TDATA_W+TUSER_W:0] port_word;

  assign port_word = {o_tdata, o_tuser, o_tlast};

  a_axi_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> $stable(
      port_word
  ));
`endif

endmodule
