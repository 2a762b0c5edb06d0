module rdm_demap
  import rdm_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  demap_cfg_t                         i_cfg,
  input  frame_cfg_t [1:0]                   i_frame_cfg,
  input  logic                               i_valid,
  input  sym_t [WORD_SYMS-1:0]               i_syms,
  input  sym_tag_t [WORD_SYMS-1:0]           i_tags,
  input  logic [BEATS_W-1:0]                 i_beats,
  output logic                               o_valid,
  output logic [BEAT_LLRS*LLR_W-1:0]         o_llr,
  output logic [WORD_SYMS*2*SOFT_W-1:0]      o_soft,
  output beat_info_t                         o_info,
  output demap_stat_t                        o_stat,
  output demap_evt_t                         o_evt
);

endmodule
