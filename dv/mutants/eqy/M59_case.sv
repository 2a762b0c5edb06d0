// the metric with its modulation tied, so that every point of the set is a constant
module rdm_demap_metric_case
  import rdm_pkg::*;
  import rdm_demap_apsk_pkg::*;
#(
    parameter  bit HAS_APSK = 1'b1,
    parameter  int MODE     = 0,
    localparam int ENERGY_W = 2 * COORD_W,
    localparam int DELTA_W  = 34
) (
    input  logic                                     i_clk,
    input  sym_t                                     i_sym,
    input  quad_t                                    i_apsk16,
    input  quad_t                                    i_apsk32,
    input  logic        [QUAD_PTS-1:0][ENERGY_W-1:0] i_energy16,
    input  logic        [QUAD_PTS-1:0][ENERGY_W-1:0] i_energy32,
    output logic signed [ DELTA_W-1:0]               o_delta   [LLR_PER_SYM]
);

  rdm_demap_metric #(
      .HAS_APSK(HAS_APSK)
  ) u_metric (
      .i_clk     (i_clk),
      .i_sym     (i_sym),
      .i_mod     (mod_e'(MODE)),
      .i_apsk16  (i_apsk16),
      .i_apsk32  (i_apsk32),
      .i_energy16(i_energy16),
      .i_energy32(i_energy32),
      .o_delta   (o_delta)
  );

endmodule
