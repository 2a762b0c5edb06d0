module rdm_carrier_ff
  import rdm_pkg::*;
#(
  parameter int WORD_PTS = GW_WORD_PTS
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  carrier_cfg_t             i_cfg,
  input  frame_cfg_t [1:0]         i_frame_cfg,
  input  logic                     i_valid,
  input  sym_t [WORD_PTS-1:0]      i_pts,
  input  logic [FREQ_W-1:0]        i_freq,
  input  sym_tag_t [WORD_SYMS-1:0] i_tags,
  input  logic [BEATS_W-1:0]       i_beats,
  output logic                     o_valid,
  output sym_t [WORD_PTS-1:0]      o_pts,
  output sym_tag_t [WORD_SYMS-1:0] o_tags,
  output logic [BEATS_W-1:0]       o_beats,
  output carrier_stat_t            o_stat,
  output carrier_evt_t             o_evt
);

endmodule
