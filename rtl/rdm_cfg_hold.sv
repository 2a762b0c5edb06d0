module rdm_cfg_hold
  import rdm_pkg::*;
#(
    parameter int WIDTH = 1,
    parameter int DELAY = 0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic     [    WIDTH-1:0] i_cfg,
    input  logic                     i_load,
    input  logic                     i_now,
    input  logic                     i_bank,
    input  logic                     i_valid,
    input  sym_tag_t [WORD_SYMS-1:0] i_tags,
    output logic     [    WIDTH-1:0] o_cfg
);

  // first word past the reader with symbols of the target's bank and none of earlier frames
  logic wait_r;
  logic want_r;
  logic seen;
  logic switch_now;

  assign seen = wait_r && i_valid && word_holds_bank(
      i_tags, want_r
  ) && !word_holds_bank(
      i_tags, !want_r
  );

  if (DELAY == 0) begin : g_direct
    assign switch_now = seen;
  end else begin : g_delay
    logic [DELAY-1:0] seen_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seen_r <= '0;
      end else begin
        seen_r <= DELAY'({seen_r, seen});
      end
    end

    assign switch_now = seen_r[DELAY-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
      want_r <= 1'b0;
    end else if (i_load) begin
      wait_r <= !i_now;
      want_r <= i_bank;
    end else if (switch_now) begin
      wait_r <= 1'b0;
    end
  end

  // the value before the strobe, kept while the reader still holds earlier frames
  logic [WIDTH-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!wait_r) held_r <= i_cfg;
  end

  assign o_cfg = wait_r ? held_r : i_cfg;

`ifndef SYNTHESIS
  a_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load && !i_now |-> !wait_r);
`endif

endmodule
