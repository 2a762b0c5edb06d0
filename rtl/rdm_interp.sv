module rdm_interp
  import rdm_pkg::*;
#(
  parameter int LANES = GW_LANES,
  localparam int BASE_W = $clog2(LANES),
  localparam int COUNT_W = $clog2(LANES + 1)
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_valid,
  input  cplx_t [LANES-1:0]            i_vec,
  input  logic [FREQ_W-1:0]            i_freq,
  input  logic                         i_place_valid,
  input  logic [COUNT_W-1:0]           i_count,
  input  logic                         i_parity,
  input  logic [LANES-1:0][BASE_W-1:0] i_base,
  input  logic [LANES-1:0][MU_W-1:0]   i_mu,
  output logic                         o_valid,
  output logic [COUNT_W-1:0]           o_count,
  output logic                         o_parity,
  output sym_t [LANES-1:0]             o_pts,
  output logic [FREQ_W-1:0]            o_freq
);

endmodule
