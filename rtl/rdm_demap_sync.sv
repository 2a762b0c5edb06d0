module rdm_demap_sync
  import rdm_pkg::*;
#(
  parameter int WORD_PTS = GW_WORD_PTS
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  sync_cfg_t                      i_cfg,
  input  frame_cfg_t [1:0]               i_frame_cfg,
  input  logic                           i_bank,
  input  logic                           i_valid,
  input  sym_t [WORD_PTS-1:0]            i_pts,
  input  logic [FREQ_W-1:0]              i_freq,
  output logic                           o_valid,
  output sym_t [WORD_PTS-1:0]            o_pts,
  output logic [FREQ_W-1:0]              o_freq,
  output sym_tag_t [WORD_SYMS-1:0]       o_tags,
  output logic [BEATS_W-1:0]             o_beats,
  output sync_stat_t                     o_stat,
  output sync_evt_t                      o_evt
);

endmodule
