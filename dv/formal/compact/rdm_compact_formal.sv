module rdm_compact_formal
  import rdm_pkg::*;
#(
    parameter int LANES = TM_LANES,
    parameter int WORD_PTS = TM_WORD_PTS,
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input dropout_t               i_dropout,
    input logic                   i_valid,
    input logic     [COUNT_W-1:0] i_count,
    input logic                   i_parity,
    input sym_t     [  LANES-1:0] i_pts,
    input logic     [ FREQ_W-1:0] i_freq
);

  localparam int OCC_W = $clog2(2 * WORD_SYMS + 1);
  localparam logic [OCC_W-1:0] HOLD_OCC = OCC_W'(WORD_SYMS - 1);
  localparam logic [OCC_W-1:0] BUF_OCC = OCC_W'(2 * WORD_SYMS);
  localparam logic [COUNT_W-1:0] MAX_COUNT = COUNT_W'(LANES);

  logic                 valid;
  sym_t [ WORD_PTS-1:0] pts;
  logic [   FREQ_W-1:0] freq;
  logic [WORD_SYMS-1:0] flush;

  rdm_compact #(
      .LANES   (LANES),
      .WORD_PTS(WORD_PTS)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_dropout(i_dropout),
      .i_valid  (i_valid),
      .i_count  (i_count),
      .i_parity (i_parity),
      .i_pts    (i_pts),
      .i_freq   (i_freq),
      .o_valid  (valid),
      .o_pts    (pts),
      .o_freq   (freq),
      .o_flush  (flush)
  );

  localparam int FLUSH_W = $clog2(FLUSH_WORDS + 1);
  localparam logic [FLUSH_W-1:0] FLUSH_LAST = FLUSH_W'(FLUSH_WORDS - 1);

  logic init_r = 1'b1;
  logic flush_done_r;

  // a flush clock that emits no full word leaves the buffer empty
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    flush_done_r <= i_rst_n && u_dut.flush_on && !u_dut.emit_full;
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_valid) assume (i_count <= MAX_COUNT);
    if (i_rst_n && !init_r) begin
      assert (u_dut.occ_r <= HOLD_OCC);
      assert (u_dut.occ_r + OCC_W'(u_dut.new_count_r) <= BUF_OCC);
      assert (!u_dut.flush_r || u_dut.flush_count_r <= FLUSH_LAST);
      assert (flush == '0 || valid);
      if (flush_done_r) assert (u_dut.occ_r == '0);
    end
  end
`endif

endmodule
