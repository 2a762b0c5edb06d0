module rdm_demap_side
  import rdm_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                                                       i_valid,
    input  sym_t       [         WORD_SYMS-1:0]                        i_syms,
    input  sym_tag_t   [         WORD_SYMS-1:0]                        i_tags,
    input  mod_e       [         WORD_SYMS-1:0]                        i_mods,
    input  logic       [           BEATS_W-1:0]                        i_beats,
    input  logic       [         WORD_SYMS-1:0][LLR_PER_SYM*LLR_W-1:0] i_llr,
    input  logic       [         WORD_SYMS-1:0][      LLR_PER_SYM-1:0] i_llr_sat,
    output logic                                                       o_mer_valid,
    output sym_t       [         WORD_SYMS-1:0]                        o_mer_syms,
    output logic       [         WORD_SYMS-1:0]                        o_mer_data,
    output sym_t       [         WORD_SYMS-1:0]                        o_llr_syms,
    output mod_e       [         WORD_SYMS-1:0]                        o_llr_mods,
    output logic                                                       o_valid,
    output logic       [   BEAT_LLRS*LLR_W-1:0]                        o_llr,
    output logic       [WORD_SYMS*2*SOFT_W-1:0]                        o_soft,
    output beat_info_t                                                 o_info,
    output evt_cnt_t                                                   o_llr_sat
);

  localparam int INDEX_W = $clog2(WORD_SYMS);
  localparam int COUNT_W = $clog2(WORD_SYMS + 1);
  localparam int SLOT_W = LLR_PER_SYM * LLR_W;
  localparam int SOFT_SLOT_W = 2 * SOFT_W;
  localparam logic [SYM_CNT_W-1:0] MAX_COUNT = SYM_CNT_W'(WORD_SYMS);

  // clocks from the demapper's i_valid to the mer estimator, the llr pipeline and the beat
  localparam int MER_STAGE = 1 + SLICER_LAT;
  localparam int LLR_STAGE = 7;
  localparam int LLR_STAGES = 9;
  localparam int DEMAP_LAT = LLR_STAGE + LLR_STAGES + 1;

  // only the field, the frame end and the frame id of a tag matter here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_tags;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    unused_tags = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      unused_tags = unused_tags ^ i_tags[s].sof ^ i_tags[s].hdr_known ^ i_tags[s].hdr_bit
          ^ i_tags[s].bank;
    end
  end

  // data symbols and their places in the beat
  typedef struct packed {
    logic [WORD_SYMS-1:0]              data;
    logic [WORD_SYMS-1:0][INDEX_W-1:0] source;
    beat_info_t                        info;
  } side_t;

  logic  [WORD_SYMS-1:0] data_mask;
  side_t                 side;
  logic  [  COUNT_W-1:0] data_count;
  logic                  found;

  always_comb begin
    side       = '0;
    data_count = '0;
    found      = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      data_mask[s] = i_tags[s].field == FLD_DATA;
      if (data_mask[s]) begin
        side.source[data_count[INDEX_W-1:0]] = s[INDEX_W-1:0];
        if (!found) begin
          side.info.frame_id = i_tags[s].frame_id;
        end
        if (i_tags[s].eof) begin
          side.info.last    = 1'b1;
          side.info.aborted = i_tags[s].aborted;
        end
        found      = 1'b1;
        data_count = data_count + 1'b1;
      end
    end
    side.data       = data_mask;
    side.info.count = data_count;
    side.info.first = i_beats != '0;
    side.info.beats = i_beats;
  end

  // delay lines to the multiply and to the beat
  localparam int SIDE_STAGES = DEMAP_LAT - 2;

  logic  [SIDE_STAGES-1:0] beat_pipe_r;
  logic  [SIDE_STAGES-1:0] valid_pipe_r;
  side_t                   side_pipe_r  [SIDE_STAGES];
  sym_t  [  WORD_SYMS-1:0] sym_pipe_r   [SIDE_STAGES];
  mod_e  [  WORD_SYMS-1:0] mod_pipe_r   [SIDE_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_pipe_r  <= '0;
      valid_pipe_r <= '0;
    end else begin
      beat_pipe_r  <= {beat_pipe_r[SIDE_STAGES-2:0], i_valid & (data_mask != '0)};
      valid_pipe_r <= {valid_pipe_r[SIDE_STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_pipe_r[0] <= side;
    sym_pipe_r[0]  <= i_syms;
    mod_pipe_r[0]  <= i_mods;
    for (int k = 1; k < SIDE_STAGES; k++) begin
      side_pipe_r[k] <= side_pipe_r[k-1];
      sym_pipe_r[k]  <= sym_pipe_r[k-1];
      mod_pipe_r[k]  <= mod_pipe_r[k-1];
    end
  end

  assign o_mer_valid = valid_pipe_r[MER_STAGE-2];
  assign o_mer_syms  = sym_pipe_r[MER_STAGE-2];
  assign o_mer_data  = side_pipe_r[MER_STAGE-2].data;
  assign o_llr_syms  = sym_pipe_r[LLR_STAGE-2];
  assign o_llr_mods  = mod_pipe_r[LLR_STAGE-2];

  // pack the data symbols to the low end
  side_t                    side_last;
  sym_t     [WORD_SYMS-1:0] syms_last;
  evt_cnt_t                 sat_count;

  assign side_last = side_pipe_r[SIDE_STAGES-1];
  assign syms_last = sym_pipe_r[SIDE_STAGES-1];

  always_comb begin
    sat_count = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      for (int b = 0; b < LLR_PER_SYM; b++) begin
        sat_count = sat_count + EVT_W'(side_last.data[s] & i_llr_sat[s][b]);
      end
    end
  end

  logic                                   valid_r;
  logic       [      BEAT_LLRS*LLR_W-1:0] llr_r;
  logic       [WORD_SYMS*SOFT_SLOT_W-1:0] soft_r;
  beat_info_t                             info_r;
  evt_cnt_t                               sat_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < WORD_SYMS; j++) begin
      if (j[COUNT_W-1:0] < side_last.info.count) begin
        llr_r[j*SLOT_W+:SLOT_W] <= i_llr[side_last.source[j]];
        soft_r[j*SOFT_SLOT_W+:SOFT_SLOT_W] <= {
          syms_last[side_last.source[j]].im, syms_last[side_last.source[j]].re
        };
      end else begin
        llr_r[j*SLOT_W+:SLOT_W]            <= '0;
        soft_r[j*SOFT_SLOT_W+:SOFT_SLOT_W] <= '0;
      end
    end
    info_r <= side_last.info;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      sat_r   <= '0;
    end else begin
      valid_r <= beat_pipe_r[SIDE_STAGES-1];
      sat_r   <= beat_pipe_r[SIDE_STAGES-1] ? sat_count : '0;
    end
  end

  assign o_valid   = valid_r;
  assign o_llr     = llr_r;
  assign o_soft    = soft_r;
  assign o_info    = info_r;
  assign o_llr_sat = sat_r;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_info.count != '0 && o_info.count <= MAX_COUNT);

  a_first_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_info.first == (o_info.beats != '0));

  a_abort_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_info.aborted |-> o_info.last);
`endif

endmodule
