module rdm_demap_sync_len
  import rdm_pkg::*;
#(
    localparam int LEN_W = 14,
    localparam int PERIOD_W = 11
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the length reads only the length fields of each bank
    input  frame_cfg_t [         1:0] i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_bank,
    input  logic       [         2:0] i_lane,
    output logic                      o_valid,
    output logic       [   LEN_W-1:0] o_length,
    output logic       [PERIOD_W-1:0] o_period,
    output logic       [ BEATS_W-1:0] o_beats
);

  localparam int QUOT_W = DATA_LEN_W - 5;
  localparam int DIV_W = PILOT_CODE_W + 1;
  localparam logic [LEN_W-1:0] HDR_LEN = LEN_W'(HDR_SYMS);

  function automatic logic [QUOT_W-1:0] divide(input logic [QUOT_W-1:0] dividend,
                                               input logic [DIV_W-1:0] divisor);
    logic [QUOT_W-1:0] quotient;
    logic [  QUOT_W:0] rest;
    rest     = '0;
    quotient = '0;
    for (int i = QUOT_W - 1; i >= 0; i--) begin
      rest = {rest[QUOT_W-1:0], dividend[i]};
      if (rest >= (QUOT_W + 1)'(divisor)) begin
        rest        = rest - (QUOT_W + 1)'(divisor);
        quotient[i] = 1'b1;
      end
    end
    return quotient;
  endfunction

  logic [1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
    end
  end

  // Pilot blocks, floor((N - 1) / P). Both banks are divided and the bank only
  // picks a quotient, because the bank of a decision settles late in the clock.
  logic       [QUOT_W-1:0] blocks[2];
  /* verilator lint_off UNUSEDSIGNAL */
  // the selected bank gives only its length fields
  frame_cfg_t              cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign blocks[b] = i_cfg[b].pilot_en ? divide(
        QUOT_W'((i_cfg[b].data_len - DATA_LEN_W'(1'b1)) >> 5), {1'b0, i_cfg[b].pilot_code} + 1'b1
    ) : '0;
  end

  assign cfg = i_cfg[i_bank];

  logic [    QUOT_W-1:0] blocks1_r;
  logic [DATA_LEN_W-1:0] data1_r;
  logic [  UW_LEN_W-1:0] uw_len1_r;
  logic [           2:0] lane1_r;
  logic [  PERIOD_W-1:0] period1_r;

  always_ff @(posedge i_clk) begin
    blocks1_r <= blocks[i_bank];
    data1_r   <= cfg.data_len;
    uw_len1_r <= cfg.uw_len;
    lane1_r   <= i_lane + cfg.uw_len[2:0];
    // pilot_code 31 gives P = 1,024, so the spacing is formed in the full period width
    period1_r <= (PERIOD_W'(cfg.pilot_code) + PERIOD_W'(1'b1)) << 5;
  end

  // length and beat count
  logic [LEN_W-1:0] span;
  logic [LEN_W-1:0] words;
  logic [LEN_W-1:0] pilot_words;

  assign span = LEN_W'(data1_r) + {2'b00, blocks1_r, 5'b00000};
  assign words = ((LEN_W'(lane1_r) + span - LEN_W'(1'b1)) >> 3) + LEN_W'(1'b1);
  assign pilot_words = (lane1_r == '0) ? LEN_W'({blocks1_r, 2'b00})
      : LEN_W'({blocks1_r, 1'b0}) + LEN_W'(blocks1_r);

  always_ff @(posedge i_clk) begin
    o_length <= LEN_W'(uw_len1_r) + HDR_LEN + span;
    o_period <= period1_r;
    o_beats  <= BEATS_W'(words - pilot_words);
  end

  assign o_valid = valid_r[1];

`ifndef SYNTHESIS
  a_data_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> cfg.data_len != '0 && cfg.data_len <= 12'd2048);
`endif

endmodule
