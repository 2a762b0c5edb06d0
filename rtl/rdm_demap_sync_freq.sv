module rdm_demap_sync_freq
  import rdm_pkg::*;
#(
    localparam int ONTIME_W   = WORD_SYMS * 2 * SYM_W,
    localparam int STEP_TOP_W = 18,
    localparam int APPLIED_W  = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [  ONTIME_W-1:0] i_y,
    input  logic [    FREQ_W-1:0] i_freq,
    input  logic [STEP_TOP_W-1:0] i_step_top,
    output logic [  ONTIME_W-1:0] o_y,
    output logic [ APPLIED_W-1:0] o_applied
);

  localparam int PART_W = 16 + STEP_TOP_W;
  localparam int HALF_W = 32;

  // applied frequency per half-symbol in two partial products
  logic [HALF_W-1:0] high_r;
  logic [PART_W-1:0] low_r;
  logic [APPLIED_W-1:0] symbol;

  // reset, so that the phase of the coherent engines never depends on initial values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r <= '0;
      low_r  <= '0;
    end else if (i_valid) begin
      high_r <= HALF_W'(unsigned'(PART_W'(signed'(i_freq[FREQ_W-1:16]))
                                  * PART_W'(signed'({1'b0, i_step_top}))));
      low_r <= PART_W'(i_freq[15:0]) * PART_W'(i_step_top);
    end
  end

  assign symbol = APPLIED_W'((high_r + HALF_W'(low_r >> 16)) >> (HALF_W - 1 - APPLIED_W));

  // per symbol, aligned with the points of its own word
  logic [ONTIME_W-1:0] y1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_applied <= '0;
    end else if (i_valid) begin
      o_applied <= symbol;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      y1_r <= i_y;
      o_y  <= y1_r;
    end
  end

`ifndef SYNTHESIS
  a_zero_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_step_top == '0 |=> high_r == '0 && low_r == '0);
`endif

endmodule
