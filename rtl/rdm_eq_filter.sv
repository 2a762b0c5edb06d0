module rdm_eq_filter
  import rdm_pkg::*;
  import rdm_eq_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  window_t                             i_window,
    input  taps_t                               i_taps,
    output logic                                o_valid,
    output sym_t    [            WORD_SYMS-1:0] o_syms,
    output logic    [$clog2(2*WORD_SYMS+1)-1:0] o_sat
);

  localparam int STAGES = 6;
  localparam int SAT_CNT_W = $clog2(2 * WORD_SYMS + 1);

  // valid chain
  logic [STAGES-1:0] valid_r;
  logic              valid_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      valid_out_r <= 1'b0;
    end else begin
      valid_r     <= {valid_r[STAGES-2:0], i_valid};
      valid_out_r <= valid_r[STAGES-1];
    end
  end

  // one filter per output symbol, tap k on the point k places before the last one it reads
  logic [WORD_SYMS-1:0] sat_re;
  logic [WORD_SYMS-1:0] sat_im;

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_sym
    sym_t [EQ_TAPS-1:0] points;

    always_comb begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        points[k] = i_window[15+2*s-k];
      end
    end

    rdm_eq_filter_sym u_sym (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_points(points),
        .i_taps  (i_taps),
        .o_sym   (o_syms[s]),
        .o_sat_re(sat_re[s]),
        .o_sat_im(sat_im[s])
    );
  end

  // saturations of the word on the outputs
  logic [SAT_CNT_W-1:0] sat_count;

  always_comb begin
    sat_count = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      sat_count = sat_count + SAT_CNT_W'(sat_re[s]) + SAT_CNT_W'(sat_im[s]);
    end
  end

  assign o_valid = valid_out_r;
  assign o_sat   = valid_out_r ? sat_count : '0;

`ifndef SYNTHESIS
  a_sat_only_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_sat == '0);
  a_sat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_sat) <= 2 * WORD_SYMS);
`endif

endmodule
