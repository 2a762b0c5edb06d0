module rdm_derot
  import rdm_pkg::*;
#(
  parameter int LANES = GW_LANES
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  derot_cfg_t               i_cfg,
  input  logic signed [FREQ_W-1:0] i_fll_freq,
  input  logic                     i_valid,
  input  cplx_t [LANES-1:0]        i_vec,
  output logic                     o_valid,
  output cplx_t [LANES-1:0]        o_vec,
  output logic [FREQ_W-1:0]        o_freq,
  output derot_stat_t              o_stat,
  output derot_evt_t               o_evt
);

endmodule
