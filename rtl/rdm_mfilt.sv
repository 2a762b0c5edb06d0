module rdm_mfilt
  import rdm_pkg::*;
#(
  parameter int LANES = GW_LANES
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  mfilt_cfg_t        i_cfg,
  input  logic              i_valid,
  input  cplx_t [LANES-1:0] i_vec,
  input  logic [FREQ_W-1:0] i_freq,
  output logic              o_valid,
  output cplx_t [LANES-1:0] o_vec,
  output logic [FREQ_W-1:0] o_freq,
  output mfilt_stat_t       o_stat,
  output mfilt_evt_t        o_evt
);

endmodule
