module rdm_cfg_bank
  import rdm_pkg::*;
#(
    parameter  int SPAN_WORDS = 768,
    parameter  int COUNT_W    = 10,
    localparam int SPAN_W     = $clog2(SPAN_WORDS + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_bank,
    input  logic                     i_write,
    input  logic                     i_dropout_active,
    input  logic                     i_sync_active,
    input  logic                     i_out_valid,
    input  sym_tag_t [WORD_SYMS-1:0] i_out_tags,
    input  logic                     i_last_valid,
    input  sym_tag_t [WORD_SYMS-1:0] i_last_tags,
    output logic     [          1:0] o_free
);

  localparam logic [SPAN_W-1:0] SPAN = SPAN_W'(SPAN_WORDS);

  // flip of the active bank
  logic bank_prev_r;
  logic flip;
  logic used_r;

  assign flip = i_bank != bank_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_prev_r <= 1'b0;
      used_r      <= 1'b0;
    end else begin
      bank_prev_r <= i_bank;
      if (flip) used_r <= i_sync_active;
      else if (i_sync_active) used_r <= 1'b1;
    end
  end

  // The synchronizer reads the bank of a frame between its input and its output, and a
  // frame armed before the flip can start a frame length after it. A bank under which the
  // synchronizer left its search is therefore held after it goes inactive until a frame of
  // the new bank leaves the synchronizer, since frames leave in the order they were armed,
  // or until SPAN_WORDS output words have passed. A dropout clock counts as a word because
  // the flush moves one word a clock and cuts the frames behind it.
  logic [1:0][ SPAN_W-1:0] span_r;
  logic [1:0][COUNT_W-1:0] words_r;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    localparam logic BANK = 1'(unsigned'(b));
    logic enter;
    logic leave;

    assign enter = i_out_valid && word_holds_bank(i_out_tags, BANK);
    assign leave = i_last_valid && word_holds_bank(i_last_tags, BANK);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        span_r[b] <= '0;
      end else if (flip && bank_prev_r == BANK) begin
        span_r[b] <= (used_r || i_sync_active) ? SPAN : '0;
      end else if (i_out_valid && word_holds_bank(i_out_tags, !BANK) && i_bank != BANK) begin
        span_r[b] <= '0;
      end else if (span_r[b] != '0 && (i_out_valid || i_dropout_active)) begin
        span_r[b] <= span_r[b] - 1'b1;
      end
    end

    // words between the synchronizer output and the demapper input
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        words_r[b] <= '0;
      end else if (enter && !leave) begin
        words_r[b] <= words_r[b] + 1'b1;
      end else if (leave && !enter) begin
        words_r[b] <= words_r[b] - 1'b1;
      end
    end

    assign o_free[b] = span_r[b] == '0 && words_r[b] == '0;
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < 2; b++) begin : g_check
    a_words_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid && word_holds_bank(
        i_out_tags, 1'(unsigned'(b))
    ) |-> words_r[b] != '1);

    a_words_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_last_valid && word_holds_bank(
        i_last_tags, 1'(unsigned'(b))
    ) |-> words_r[b] != '0 || (i_out_valid && word_holds_bank(
        i_out_tags, 1'(unsigned'(b))
    )));
  end

  // the bank strobe writes the inactive bank only once no word of it is left
  a_write_free_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> o_free[!i_bank]);
`endif

endmodule
