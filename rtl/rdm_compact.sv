module rdm_compact
  import rdm_pkg::*;
#(
  parameter int LANES = GW_LANES,
  parameter int WORD_PTS = GW_WORD_PTS,
  localparam int COUNT_W = $clog2(LANES + 1)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_valid,
  input  logic [COUNT_W-1:0]   i_count,
  input  logic                 i_parity,
  input  sym_t [LANES-1:0]     i_pts,
  input  logic [FREQ_W-1:0]    i_freq,
  output logic                 o_valid,
  output sym_t [WORD_PTS-1:0]  o_pts,
  output logic [FREQ_W-1:0]    o_freq
);

endmodule
