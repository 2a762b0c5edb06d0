module rdm_demap_sync_search
  import rdm_pkg::*;
#(
    parameter  int POS_W = 16,
    localparam int SUM_W = 18
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic        [WORD_SYMS-1:0]            i_flush,
    input  logic        [    POS_W-1:0]            i_pos,
    input  logic                                   i_hold,
    input  logic                                   i_cut,
    input  logic        [    POS_W-1:0]            i_cut_pos,
    input  logic        [    POS_W-1:0]            i_corr_pos,
    input  logic        [WORD_SYMS-1:0]            i_corr_pass,
    input  logic        [WORD_SYMS-1:0][SUM_W-1:0] i_corr_mag,
    input  logic signed [    SUM_W-1:0]            i_corr_re  [WORD_SYMS],
    input  logic signed [    SUM_W-1:0]            i_corr_im  [WORD_SYMS],
    input  logic                                   i_enable,
    input  logic                                   i_search,
    output logic                                   o_hit,
    output logic        [    POS_W-1:0]            o_start,
    output logic signed [    SUM_W-1:0]            o_re,
    output logic signed [    SUM_W-1:0]            o_im,
    output logic        [    POS_W-1:0]            o_cut_pos
);

  localparam int CUT_BLOCK = 512;
  localparam int FLUSH_HOLD = 24;
  localparam int FLUSH_HOLD_W = $clog2(FLUSH_HOLD + 1);

  // strongest passing candidate of the word in three rounds of pairs, the
  // lower lane winning a tie
  localparam int ROUNDS = $clog2(WORD_SYMS);

  typedef struct packed {
    logic             pass;
    logic [2:0]       lane;
    logic [SUM_W-1:0] mag;
  } pick_t;

  pick_t pick[ROUNDS+1][WORD_SYMS];

  always_comb begin
    for (int o = 0; o < WORD_SYMS; o++) begin
      pick[0][o] = '{pass: i_corr_pass[o], lane: $unsigned(3'(o)), mag: i_corr_mag[o]};
    end
    for (int r = 0; r < ROUNDS; r++) begin
      for (int o = 0; o < WORD_SYMS; o++) begin
        pick[r+1][o] = '0;
      end
      for (int o = 0; o < (WORD_SYMS >> (r + 1)); o++) begin
        pick_t low;
        pick_t high;
        low = pick[r][2*o];
        high = pick[r][2*o+1];
        pick[r+1][o] = (low.pass && (!high.pass || low.mag >= high.mag)) ? low : high;
      end
    end
  end

  logic       hit;
  logic [2:0] lane;

  assign hit  = pick[ROUNDS][0].pass;
  assign lane = pick[ROUNDS][0].lane;

  // cut position and the block after it
  logic [POS_W-1:0] cut_pos_r;
  logic             cut_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_pos_r   <= '0;
      cut_block_r <= 1'b0;
    end else if (i_cut) begin
      cut_pos_r   <= i_cut_pos;
      cut_block_r <= 1'b1;
    end else if ($signed(i_pos - cut_pos_r) > $signed(POS_W'(CUT_BLOCK))) begin
      cut_block_r <= 1'b0;
    end
  end

  // A correlation window that holds flush symbols and a few real ones can pass
  // the threshold on those alone, so the search waits until every window is
  // clear of flush symbols.
  logic [FLUSH_HOLD_W-1:0] flush_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_hold_r <= '0;
    end else if (i_valid) begin
      if (i_flush != '0) begin
        flush_hold_r <= FLUSH_HOLD_W'(FLUSH_HOLD);
      end else if (flush_hold_r != '0) begin
        flush_hold_r <= flush_hold_r - 1'b1;
      end
    end
  end

  // Right after a cut the correlator can still see a unique word that ends before
  // the cut, whose frame would run on into the flush words, so such starts are
  // not taken.
  logic [POS_W-1:0] start;
  logic [POS_W-1:0] rel;

  assign start = i_corr_pos + POS_W'(lane);
  assign rel   = start - cut_pos_r;

  // the choice is registered before the controller takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hit <= 1'b0;
    end else begin
      o_hit <= i_valid && i_enable && i_search && !i_cut && hit && !i_hold && (!cut_block_r || !rel[POS_W-1])
          && flush_hold_r == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_start <= start;
      o_re    <= i_corr_re[lane];
      o_im    <= i_corr_im[lane];
    end
  end

  assign o_cut_pos = cut_pos_r;

`ifndef SYNTHESIS
  a_hit_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && hit |-> i_corr_pass[lane]);
`endif

endmodule
