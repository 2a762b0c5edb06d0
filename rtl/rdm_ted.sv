module rdm_ted
  import rdm_pkg::*;
#(
  parameter int LANES = GW_LANES,
  localparam int BASE_W = $clog2(LANES),
  localparam int COUNT_W = $clog2(LANES + 1)
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  ted_cfg_t                        i_cfg,
  input  logic                            i_valid,
  input  logic [COUNT_W-1:0]              i_count,
  input  logic                            i_parity,
  input  sym_t [LANES-1:0]                i_pts,
  input  logic signed [CORR_W+BASE_W+5:0] i_wsum,
  output logic signed [CORR_W-1:0]        o_corr,
  output ted_stat_t                       o_stat,
  output ted_evt_t                        o_evt
);

endmodule
