module rdm_obuf
  import rdm_pkg::*;
#(
  parameter int DATA_W = TDATA_W
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_valid,
  input  logic [DATA_W-1:0]  i_data,
  input  beat_info_t         i_info,
  output logic               o_tvalid,
  input  logic               i_tready,
  output logic [TDATA_W-1:0] o_tdata,
  output logic [TUSER_W-1:0] o_tuser,
  output logic               o_tlast,
  output obuf_stat_t         o_stat,
  output obuf_evt_t          o_evt
);

endmodule
