module rdm_obuf_layout
  import rdm_pkg::*;
#(
    localparam int FRAMES = 2 ** FRAME_ID_W,
    localparam logic [SEGMENT_W-1:0] PILOT_BLOCK = SEGMENT_W'(32)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  frame_cfg_t    [           1:0] i_frame_cfg,
    input  logic                           i_valid,
    input  sym_tag_t      [ WORD_SYMS-1:0] i_tags,
    input  logic          [   BEATS_W-1:0] i_beats,
    input  logic          [FRAME_ID_W-1:0] i_frame_id,
    output frame_layout_t                  o_layout
);

  // first data symbol of the word that carries an accepted frame's beat count
  logic [2:0] lane;
  logic       found;

  always_comb begin
    lane  = '0;
    found = 1'b0;
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      if (i_tags[s].field == FLD_DATA) begin
        lane  = 3'(unsigned'(s));
        found = 1'b1;
      end
    end
  end

  // The bank of a frame is still in use while its first data word leaves the synchronizer, so
  // the layout is taken there and kept by frame id until the frame's first beat reaches the
  // output buffers.
  logic          [FRAME_ID_W-1:0] frame_id;
  frame_cfg_t                     cfg;
  frame_layout_t                  layout;
  frame_layout_t                  table_r  [FRAMES];

  assign frame_id = i_tags[lane].frame_id;
  assign cfg = i_frame_cfg[i_tags[lane].bank];
  assign layout.lane = lane;
  assign layout.data_len = cfg.data_len;
  assign layout.segment = cfg.pilot_en ? SEGMENT_W'({cfg.pilot_code, 5'b00000}) + PILOT_BLOCK : '0;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_beats != '0 && found) begin
      table_r[frame_id] <= layout;
    end
  end

  assign o_layout = table_r[i_frame_id];

  // the other tag and frame fields belong to later units
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_fields = ^{cfg.uw_len, cfg.uw, cfg.modulation};

`ifndef SYNTHESIS
  a_beats_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_beats != '0 |-> found);
`endif

endmodule
