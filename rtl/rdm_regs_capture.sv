module rdm_regs_capture
  import rdm_pkg::*;
  import rdm_regs_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_arm,
    input  logic                       i_at_frame,
    input  logic                       i_valid,
    input  sym_t     [  WORD_SYMS-1:0] i_syms,
    input  sym_tag_t [  WORD_SYMS-1:0] i_tags,
    input  logic                       i_rd,
    input  logic     [CAP_INDEX_W-1:0] i_rd_index,
    output logic     [ APB_DATA_W-1:0] o_rd_data,
    output logic                       o_available,
    output logic     [ APB_DATA_W-1:0] o_status,
    output logic                       o_done
);

  localparam int ROW_W = WORD_SYMS * SYM_W * 2;
  localparam logic [CAP_ROW_W-1:0] LAST_ROW = CAP_ROW_W'(CAP_ROWS - 1);

  typedef enum logic [1:0] {
    CAP_IDLE = 2'd0,
    CAP_WAIT = 2'd1,
    CAP_FILL = 2'd2
  } cap_state_e;

  // frame start in the word
  logic                  sof_any;
  logic [CAP_LANE_W-1:0] sof_lane;

  always_comb begin
    sof_any  = 1'b0;
    sof_lane = '0;
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      if (i_tags[s].sof) begin
        sof_any  = 1'b1;
        sof_lane = CAP_LANE_W'(unsigned'(s));
      end
    end
  end

  // fill control
  cap_state_e                  state_r;
  cap_state_e                  state_nxt;
  logic       [ CAP_ROW_W-1:0] row_r;
  logic       [ CAP_ROW_W-1:0] row_nxt;
  logic       [CAP_LANE_W-1:0] sof_lane_r;
  logic       [CAP_LANE_W-1:0] sof_lane_nxt;
  logic                        available_r;
  logic                        available_nxt;
  logic                        done_r;
  logic                        write;
  logic                        last_write;

  assign write = i_valid && !i_arm && (state_r == CAP_FILL || (state_r == CAP_WAIT && sof_any));
  assign last_write = write && row_r == LAST_ROW;

  always_comb begin
    state_nxt     = state_r;
    row_nxt       = row_r;
    sof_lane_nxt  = sof_lane_r;
    available_nxt = available_r;
    if (i_arm) begin
      state_nxt     = i_at_frame ? CAP_WAIT : CAP_FILL;
      row_nxt       = '0;
      sof_lane_nxt  = '0;
      available_nxt = 1'b0;
    end else if (last_write) begin
      state_nxt     = CAP_IDLE;
      row_nxt       = '0;
      available_nxt = 1'b1;
    end else if (write) begin
      state_nxt = CAP_FILL;
      row_nxt   = row_r + 1'b1;
      if (state_r == CAP_WAIT) begin
        sof_lane_nxt = sof_lane;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CAP_IDLE;
      row_r       <= '0;
      sof_lane_r  <= '0;
      available_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      row_r       <= row_nxt;
      sof_lane_r  <= sof_lane_nxt;
      available_r <= available_nxt;
      done_r      <= last_write;
    end
  end

  // one port, written while filling and read only once the capture is available
  logic [CAP_ROW_W-1:0] ram_addr;
  logic [    ROW_W-1:0] ram_rdata;

  assign ram_addr = write ? row_r : i_rd_index[CAP_INDEX_W-1-:CAP_ROW_W];

  rdm_ram_1p #(
      .DEPTH(CAP_ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (write || i_rd),
      .i_we   (write),
      .i_addr (ram_addr),
      .i_wdata(ROW_W'(i_syms)),
      .o_rdata(ram_rdata)
  );

  // symbol select
  logic [CAP_LANE_W-1:0] lane_r;
  typedef sym_t [WORD_SYMS-1:0] row_syms_t;
  row_syms_t row_syms;

  always_ff @(posedge i_clk) begin
    if (i_rd) begin
      lane_r <= i_rd_index[CAP_LANE_W-1:0];
    end
  end

  assign row_syms = row_syms_t'(ram_rdata);
  assign o_rd_data = row_syms[lane_r];

  assign o_available = available_r;
  assign o_done = done_r;
  assign o_status = {
    7'd0, row_r, 9'd0, sof_lane_r, 1'b0, state_r == CAP_WAIT, available_r, state_r != CAP_IDLE
  };

`ifndef SYNTHESIS
  a_read_only_when_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> available_r && !write);

  a_available_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) available_r |-> state_r == CAP_IDLE);

  a_done_sets_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> available_r);
`endif

endmodule
