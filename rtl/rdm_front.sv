module rdm_front
  import rdm_pkg::*;
#(
  parameter int LANES = GW_LANES
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  front_cfg_t        i_cfg,
  input  logic              i_valid,
  input  cplx_t [LANES-1:0] i_vec,
  output logic              o_valid,
  output cplx_t [LANES-1:0] o_vec,
  output front_stat_t       o_stat,
  output front_evt_t        o_evt
);

endmodule
