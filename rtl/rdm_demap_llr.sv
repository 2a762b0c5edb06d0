module rdm_demap_llr
  import rdm_pkg::*;
  import rdm_demap_apsk_pkg::*;
  import rdm_demap_recip_pkg::*;
#(
    parameter  bit HAS_APSK = 1'b1,
    localparam int SHIFT_W  = 4
) (
    input  logic                                        i_clk,
    input  logic [         15:0]                        i_ring1,
    input  logic [         15:0]                        i_ring2,
    input  sym_t [WORD_SYMS-1:0]                        i_syms,
    input  mod_e [WORD_SYMS-1:0]                        i_mods,
    input  logic [  RECIP_W-1:0]                        i_recip,
    input  logic [  SHIFT_W-1:0]                        i_shift,
    output logic [WORD_SYMS-1:0][LLR_PER_SYM*LLR_W-1:0] o_llr,
    output logic [WORD_SYMS-1:0][      LLR_PER_SYM-1:0] o_sat
);

  localparam int ENERGY_W = 2 * COORD_W;
  localparam int DELTA_W = 34;
  localparam int PRE_W = 19;
  localparam int PROD_W = PRE_W + RECIP_W + 1;
  localparam int ROUND_BITS = 25;
  localparam logic signed [DELTA_W-1:0] PRE_HI = DELTA_W'(1 << (PRE_W - 2));
  localparam logic signed [DELTA_W-1:0] PRE_LO = -DELTA_W'(1 << (PRE_W - 2));
  localparam logic signed [PROD_W-1:0] HALF = PROD_W'(1 << (ROUND_BITS - 1));
  localparam logic signed [PROD_W-ROUND_BITS-1:0] LLR_MAX = 11'sd31;
  localparam logic signed [PROD_W-ROUND_BITS-1:0] LLR_MIN = -11'sd31;

  // point table and energies from the ring ratios
  radii_t                              radii_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the ring thresholds serve the slicer only
  table_t                              table_next;
  /* verilator lint_on UNUSEDSIGNAL */
  quad_t                               table16_r;
  quad_t                               table32_r;
  quad_t                               apsk16_r;
  quad_t                               apsk32_r;
  logic   [QUAD_PTS-1:0][ENERGY_W-1:0] energy16_r;
  logic   [QUAD_PTS-1:0][ENERGY_W-1:0] energy32_r;

  function automatic logic [ENERGY_W-1:0] energy(input point_t p);
    return ENERGY_W'(p.x) * ENERGY_W'(p.x) + ENERGY_W'(p.y) * ENERGY_W'(p.y);
  endfunction

  assign table_next = points(radii_r);

  always_ff @(posedge i_clk) begin
    radii_r   <= radii(i_ring1, i_ring2);
    table16_r <= table_next.apsk16;
    table32_r <= table_next.apsk32;
    apsk16_r  <= table16_r;
    apsk32_r  <= table32_r;
    for (int k = 0; k < QUAD_PTS; k++) begin
      energy16_r[k] <= energy(table16_r[k]);
      energy32_r[k] <= energy(table32_r[k]);
    end
  end

  // stages 1 to 6: metric differences per symbol
  logic signed [DELTA_W-1:0] delta[WORD_SYMS][LLR_PER_SYM];

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_sym
    rdm_demap_metric #(
        .HAS_APSK(HAS_APSK)
    ) u_metric (
        .i_clk     (i_clk),
        .i_sym     (i_syms[s]),
        .i_mod     (i_mods[s]),
        .i_apsk16  (apsk16_r),
        .i_apsk32  (apsk32_r),
        .i_energy16(energy16_r),
        .i_energy32(energy32_r),
        .o_delta   (delta[s])
    );
  end

  // stage 7: divide by 2^e and bound, every bounded value saturates later
  logic signed [    PRE_W-1:0]                  pre_r        [WORD_SYMS][LLR_PER_SYM];
  logic        [  RECIP_W-1:0]                  recip_r;
  logic signed [  DELTA_W-1:0]                  shifted      [WORD_SYMS][LLR_PER_SYM];

  // a positive difference below 2^e shifts to zero, so its sign is kept beside it for stage 9
  logic        [WORD_SYMS-1:0][LLR_PER_SYM-1:0] small_pos_r7;
  logic        [WORD_SYMS-1:0][LLR_PER_SYM-1:0] small_pos_r8;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < LLR_PER_SYM; b++) begin
        shifted[s][b] = delta[s][b] >>> i_shift;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < LLR_PER_SYM; b++) begin
        if (shifted[s][b] > PRE_HI) begin
          pre_r[s][b] <= PRE_W'(PRE_HI);
        end else if (shifted[s][b] < PRE_LO) begin
          pre_r[s][b] <= PRE_W'(PRE_LO);
        end else begin
          pre_r[s][b] <= PRE_W'(shifted[s][b]);
        end
        small_pos_r7[s][b] <= shifted[s][b] == '0 && delta[s][b] != '0;
      end
    end
    recip_r <= i_recip;
  end

  // stage 8: times the reciprocal
  logic signed [PROD_W-1:0] prod_r[WORD_SYMS][LLR_PER_SYM];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < LLR_PER_SYM; b++) begin
        prod_r[s][b] <= PROD_W'(pre_r[s][b]) * PROD_W'($signed({1'b0, recip_r}));
      end
    end
    small_pos_r8 <= small_pos_r7;
  end

  // stage 9: round half up and clamp to plus or minus 31
  logic signed [PROD_W-ROUND_BITS-1:0] rounded[WORD_SYMS][LLR_PER_SYM];

  // A difference that rounds to zero leaves as one LSB of its own sign. Zero stays the erasure
  // that pads cut frames, and the hard decision of a received symbol is kept.
  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < LLR_PER_SYM; b++) begin
        rounded[s][b] = (PROD_W - ROUND_BITS)'((prod_r[s][b] + HALF) >>> ROUND_BITS);
        if (rounded[s][b] == '0 && prod_r[s][b] < 0) rounded[s][b] = -1;
        if (rounded[s][b] == '0 && (prod_r[s][b] > 0 || small_pos_r8[s][b])) rounded[s][b] = 1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < LLR_PER_SYM; b++) begin
        o_sat[s][b] <= 1'b0;
        if (rounded[s][b] > LLR_MAX) begin
          o_llr[s][b*LLR_W+:LLR_W] <= LLR_MAX[LLR_W-1:0];
          o_sat[s][b] <= 1'b1;
        end else if (rounded[s][b] < LLR_MIN) begin
          o_llr[s][b*LLR_W+:LLR_W] <= LLR_MIN[LLR_W-1:0];
          o_sat[s][b] <= 1'b1;
        end else begin
          o_llr[s][b*LLR_W+:LLR_W] <= rounded[s][b][LLR_W-1:0];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // every scaled difference is bounded before the multiply
  localparam logic signed [PRE_W-1:0] PRE_LIMIT = 19'sh20000;

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_bound
    for (genvar b = 0; b < LLR_PER_SYM; b++) begin : g_bit
      a_pre_bound :
      assert property (@(posedge i_clk)
        1'b1 |=> pre_r[s][b] <= PRE_LIMIT && pre_r[s][b] >= -PRE_LIMIT);
    end
  end
`endif

endmodule
