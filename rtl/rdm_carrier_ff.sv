module rdm_carrier_ff
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
#(
    parameter int WORD_PTS = GW_WORD_PTS
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  carrier_cfg_t                            i_cfg,
    input  frame_cfg_t    [           1:0]          i_frame_cfg,
    input  logic                                    i_valid,
    input  sym_t          [  WORD_PTS-1:0]          i_pts,
    input  logic          [    FREQ_W-1:0]          i_freq,
    /* verilator lint_off UNUSEDSIGNAL */
    // the low bits of the step fall below the precision of the applied phase
    input  logic          [    STEP_W-1:0]          i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sym_tag_t      [ WORD_SYMS-1:0]          i_tags,
    input  logic          [   BEATS_W-1:0]          i_beats,
    input  logic                                    i_interp_en,
    input  logic                                    i_slip_en,
    input  logic          [          15:0]          i_slip_limit,
    output logic                                    o_valid,
    output sym_t          [  WORD_PTS-1:0]          o_pts,
    output sym_tag_t      [ WORD_SYMS-1:0]          o_tags,
    output logic          [   BEATS_W-1:0]          o_beats,
    output carrier_stat_t                           o_stat,
    output carrier_evt_t                            o_evt,
    output logic                                    o_known_valid,
    output logic          [ WORD_SYMS-1:0][Z_W-1:0] o_known_re,
    output logic          [ WORD_SYMS-1:0][Z_W-1:0] o_known_im,
    output logic          [ WORD_SYMS-1:0]          o_known,
    output logic                                    o_sof_any,
    output logic                                    o_sof_in_step,
    output logic          [WORD_IDX_W-1:0]          o_sof_at,
    output logic                                    o_adv_valid,
    output logic signed   [   SLOPE_W-1:0]          o_adv_slope,
    output logic signed   [ PHASE16_W-1:0]          o_adv_step,
    output logic                                    o_adv_near,
    output logic                                    o_slip
);

  localparam int ROWS = DELAY_WORDS / 2;
  localparam int ROW_ADDR_W = $clog2(ROWS);
  localparam int FILL_W = $clog2(DELAY_WORDS + 1);
  localparam int PHASE_STAGES = 5;
  localparam logic [POS_W-1:0] POS_WORD = POS_W'(WORD_SYMS);
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(DELAY_WORDS);
  localparam logic [ROW_ADDR_W-1:0] LAST_ROW = ROW_ADDR_W'(ROWS - 1);
  localparam int FRAME_IDS = 1 << FRAME_ID_W;

  typedef struct packed {
    sym_t [WORD_PTS-1:0]      pts;
    sym_tag_t [WORD_SYMS-1:0] tags;
    logic [BEATS_W-1:0]       beats;
    line_e [WORD_SYMS-1:0]    line;
    logic [WORD_SYMS-1:0]     upper;
    logic [SEQ_W-1:0]         entry;
    logic [SEQ_W-1:0]         entry_hi;
    logic [APPLIED_W-1:0]     applied;
    logic [APPLIED_W-1:0]     applied_freq;
  } line_word_t;

  localparam int LINE_WORD_W = $bits(line_word_t);

  // tag analysis and block sums
  logic                    s2_valid;
  line_word_t              s2_word;
  logic                    ref_valid;
  logic signed [SUM_W-1:0] ref_re;
  logic signed [SUM_W-1:0] ref_im;
  ref_meta_t               ref_meta;

  rdm_carrier_tag #(
      .WORD_PTS(WORD_PTS)
  ) u_tag (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_cfg   (i_frame_cfg),
      .i_valid       (i_valid),
      .i_pts         (i_pts),
      .i_tags        (i_tags),
      .i_beats       (i_beats),
      .i_freq        (i_freq),
      .i_step_top    (i_step[STEP_W-1-:STEP_TOP_W]),
      .i_interp_en   (i_interp_en),
      .o_valid       (s2_valid),
      .o_pts         (s2_word.pts),
      .o_tags        (s2_word.tags),
      .o_beats       (s2_word.beats),
      .o_line        (s2_word.line),
      .o_upper       (s2_word.upper),
      .o_entry       (s2_word.entry),
      .o_entry_hi    (s2_word.entry_hi),
      .o_applied     (s2_word.applied),
      .o_applied_freq(s2_word.applied_freq),
      .o_ref_valid   (ref_valid),
      .o_ref_re      (ref_re),
      .o_ref_im      (ref_im),
      .o_ref_meta    (ref_meta),
      .o_known_valid (o_known_valid),
      .o_known_re    (o_known_re),
      .o_known_im    (o_known_im),
      .o_known       (o_known),
      .o_sof_any     (o_sof_any),
      .o_sof_in_step (o_sof_in_step),
      .o_sof_at      (o_sof_at)
  );

  // references and their table
  logic       [    SLOT_W-1:0] o1_slot  [2];
  ref_entry_t                  o1_entry [2];
  logic                        gain_sat;
  logic                        zero_ref;
  logic       [FRAME_ID_W-1:0] slip_id;

  rdm_carrier_ref u_ref (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_amp_target(i_cfg.amp_target),
      .i_slip_en   (i_slip_en && i_interp_en && i_cfg.ff_enable),
      .i_slip_limit(i_slip_limit),
      .i_ref_valid (ref_valid),
      .i_ref_re    (ref_re),
      .i_ref_im    (ref_im),
      .i_ref_meta  (ref_meta),
      .i_read_slot (o1_slot),
      .o_entry     (o1_entry),
      .o_stat      (o_stat),
      .o_gain_sat  (gain_sat),
      .o_zero_ref  (zero_ref),
      .o_adv_valid (o_adv_valid),
      .o_adv_slope (o_adv_slope),
      .o_adv_step  (o_adv_step),
      .o_adv_near  (o_adv_near),
      .o_slip      (o_slip),
      .o_slip_id   (slip_id)
  );

  // delay line
  logic                           dl_odd_r;
  logic       [   ROW_ADDR_W-1:0] dl_row_r;
  logic       [       FILL_W-1:0] dl_fill_r;
  line_word_t                     dl_even_r;
  logic       [2*LINE_WORD_W-1:0] dl_rdata;
  logic                           dl_full;
  logic                           rd_valid_r;
  logic                           rd_odd_r;
  line_word_t                     dl_high_r;

  assign dl_full = dl_fill_r == FILL_FULL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_odd_r   <= 1'b0;
      dl_row_r   <= '0;
      dl_fill_r  <= '0;
      rd_valid_r <= 1'b0;
      rd_odd_r   <= 1'b0;
    end else begin
      rd_valid_r <= s2_valid && dl_full;
      rd_odd_r   <= dl_odd_r;
      if (s2_valid) begin
        dl_odd_r <= !dl_odd_r;
        if (!dl_full) begin
          dl_fill_r <= dl_fill_r + FILL_W'(1'b1);
        end
        if (dl_odd_r) begin
          dl_row_r <= dl_row_r == LAST_ROW ? '0 : dl_row_r + ROW_ADDR_W'(1'b1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid && !dl_odd_r) begin
      dl_even_r <= s2_word;
    end
    if (rd_valid_r && !rd_odd_r) begin
      dl_high_r <= dl_rdata[2*LINE_WORD_W-1:LINE_WORD_W];
    end
  end

  rdm_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(2 * LINE_WORD_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_en   (s2_valid && i_rst_n),
      .i_we   (dl_odd_r),
      .i_addr (dl_row_r),
      .i_wdata({s2_word, dl_even_r}),
      .o_rdata(dl_rdata)
  );

  // output word and table read
  logic                   o1_valid_r;
  line_word_t             o1_word_r;
  logic       [POS_W-1:0] o1_pos_r;
  logic       [POS_W-1:0] out_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o1_valid_r <= 1'b0;
      out_pos_r  <= '0;
    end else begin
      o1_valid_r <= rd_valid_r;
      if (rd_valid_r) begin
        out_pos_r <= out_pos_r + POS_WORD;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o1_word_r <= rd_odd_r ? dl_high_r : dl_rdata[LINE_WORD_W-1:0];
    o1_pos_r  <= out_pos_r;
  end

  // frames damaged by a slip, closed as aborted when their eof leaves
  // A frame whose eof never comes is forgotten when a start with its id enters the line.
  logic     [FRAME_IDS-1:0] abort_pending_r;
  logic     [FRAME_IDS-1:0] abort_clear;
  sym_tag_t [WORD_SYMS-1:0] o1_tags;

  always_comb begin
    abort_clear = '0;
    o1_tags     = o1_word_r.tags;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (s2_valid && s2_word.tags[s].sof) begin
        abort_clear[s2_word.tags[s].frame_id] = 1'b1;
      end
      if (o1_valid_r && o1_word_r.tags[s].eof && abort_pending_r[o1_word_r.tags[s].frame_id]) begin
        o1_tags[s].aborted = 1'b1;
        abort_clear[o1_word_r.tags[s].frame_id] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_pending_r <= '0;
    end else begin
      for (int f = 0; f < FRAME_IDS; f++) begin
        if (o_slip && slip_id == FRAME_ID_W'(unsigned'(f))) begin
          abort_pending_r[f] <= 1'b1;
        end else if (abort_clear[f]) begin
          abort_pending_r[f] <= 1'b0;
        end
      end
    end
  end

  logic [WORD_SYMS-1:0][PHASE16_W-1:0] anchor_phase;
  logic [WORD_SYMS-1:0][    POS_W-1:0] anchor_center;
  logic [WORD_SYMS-1:0][  SLOPE_W-1:0] line_slope;
  logic [WORD_SYMS-1:0][   GAIN_W-1:0] line_gain;
  logic [WORD_SYMS-1:0]                line_miss;

  assign o1_slot[0] = o1_word_r.entry[SLOT_W-1:0];
  assign o1_slot[1] = o1_word_r.entry_hi[SLOT_W-1:0];

  // A missing slope takes the word's applied frequency, so the remainder is taken as zero and the
  // points keep the derotated phase of the anchor. A slope of zero would hold the carrier phase
  // itself and turn the points by the whole applied frequency.
  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      logic upper;
      logic slope_ok;
      upper = o1_word_r.upper[s];
      anchor_phase[s] = upper ? o1_entry[1].phase : o1_entry[0].phase;
      anchor_center[s] = upper ? o1_entry[1].center : o1_entry[0].center;
      line_gain[s] = !i_cfg.amp_enable ? UNITY_GAIN : upper ? o1_entry[1].gain : o1_entry[0].gain;
      if (o1_word_r.line[s] == LINE_FWD) begin
        slope_ok = upper ? o1_entry[1].fwd_ok : o1_entry[0].fwd_ok;
        line_slope[s] = !slope_ok ? o1_word_r.applied_freq
                      : upper ? unsigned'(o1_entry[1].fwd) : unsigned'(o1_entry[0].fwd);
      end else begin
        slope_ok = upper ? o1_entry[1].back_ok : o1_entry[0].back_ok;
        line_slope[s] = !slope_ok ? o1_word_r.applied_freq
                      : upper ? unsigned'(o1_entry[1].back) : unsigned'(o1_entry[0].back);
      end
      line_miss[s] = !slope_ok && o1_word_r.tags[s].field == FLD_DATA;
    end
  end

  // symbol phases
  logic     [PHASE_STAGES-1:0]                ph_valid_r;
  sym_t     [    WORD_PTS-1:0]                ph_pts_r    [PHASE_STAGES];
  sym_tag_t [   WORD_SYMS-1:0]                ph_tags_r   [PHASE_STAGES];
  logic     [     BEATS_W-1:0]                ph_beats_r  [PHASE_STAGES];
  logic     [   WORD_SYMS-1:0]                ph_hold_r   [PHASE_STAGES];
  logic     [   WORD_SYMS-1:0][   GAIN_W-1:0] ph_gain_r   [PHASE_STAGES];
  logic     [PHASE_STAGES-1:0]                ph_miss_r;
  logic     [PHASE_STAGES-1:0]                ph_enable_r;
  logic     [   WORD_SYMS-1:0][PHASE16_W-1:0] ph_anchor_r [PHASE_STAGES];
  logic     [   WORD_SYMS-1:0][  SLOPE_W-1:0] ph_slope_r  [PHASE_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ph_valid_r <= '0;
    end else begin
      ph_valid_r <= {ph_valid_r[PHASE_STAGES-2:0], o1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    ph_pts_r[0]    <= o1_word_r.pts;
    ph_tags_r[0]   <= o1_tags;
    ph_beats_r[0]  <= o1_word_r.beats;
    ph_gain_r[0]   <= line_gain;
    ph_miss_r[0]   <= |line_miss;
    ph_enable_r[0] <= i_cfg.ff_enable;
    ph_anchor_r[0] <= anchor_phase;
    ph_slope_r[0]  <= line_slope;
    for (int s = 0; s < WORD_SYMS; s++) begin
      ph_hold_r[0][s] <= o1_word_r.line[s] == LINE_HOLD;
    end
    for (int m = 1; m < PHASE_STAGES; m++) begin
      ph_pts_r[m]    <= ph_pts_r[m-1];
      ph_tags_r[m]   <= ph_tags_r[m-1];
      ph_beats_r[m]  <= ph_beats_r[m-1];
      ph_hold_r[m]   <= ph_hold_r[m-1];
      ph_gain_r[m]   <= ph_gain_r[m-1];
      ph_miss_r[m]   <= ph_miss_r[m-1];
      ph_enable_r[m] <= ph_enable_r[m-1];
      ph_anchor_r[m] <= ph_anchor_r[m-1];
      ph_slope_r[m]  <= ph_slope_r[m-1];
    end
  end

  // applied phase of every on-time point, removed from the line
  localparam logic [APPLIED_W-1:0] ROUND_HALF = 32'h0000_8000;

  logic [WORD_SYMS-1:0][APPLIED_W-1:0] twice_freq_r;
  logic [APPLIED_W-1:0]                ap_word_r;
  logic [APPLIED_W-1:0]                ap_freq_r;
  logic [WORD_SYMS-1:0][APPLIED_W-1:0] ap_round_r;
  logic [WORD_SYMS-1:0][APPLIED_W-1:0] ap_mid_step_r;
  logic [WORD_SYMS-1:0][APPLIED_W-1:0] ap_mid_step_d_r;

  always_ff @(posedge i_clk) begin
    logic [APPLIED_W-1:0] f;
    f = o1_word_r.applied_freq;
    twice_freq_r[0] <= '0;
    twice_freq_r[1] <= f << 1;
    twice_freq_r[2] <= f << 2;
    twice_freq_r[3] <= (f << 2) + (f << 1);
    twice_freq_r[4] <= f << 3;
    twice_freq_r[5] <= (f << 3) + (f << 1);
    twice_freq_r[6] <= (f << 3) + (f << 2);
    twice_freq_r[7] <= (f << 4) - (f << 1);
    ap_word_r <= o1_word_r.applied;
    ap_freq_r <= f;
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      ap_round_r[s]    <= ROUND_HALF - ap_word_r - twice_freq_r[s];
      ap_mid_step_r[s] <= ph_slope_r[0][s] - ap_freq_r;
    end
    ap_mid_step_d_r <= ap_mid_step_r;
  end

  // offset from the anchor in half-symbols
  logic signed [15:0] offset_r[WORD_SYMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      offset_r[s] <= signed'(POS_W'({o1_pos_r + POS_W'(unsigned'(s)), 1'b0}) - anchor_center[s]);
    end
  end

  // slope times offset, split in two 16-bit products
  logic        [WORD_SYMS-1:0][15:0] prod_high_r;
  logic signed [         32:0]       prod_low_r  [WORD_SYMS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      prod_high_r[s] <= ph_slope_r[0][s][31:16] * unsigned'(offset_r[s]);
      prod_low_r[s]  <= 33'(signed'({1'b0, ph_slope_r[0][s][15:0]})) * 33'(offset_r[s]);
    end
  end

  logic [WORD_SYMS-1:0][31:0] ramp_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      ramp_r[s] <= {prod_high_r[s], 16'd0} + prod_low_r[s][31:0] + ap_round_r[s];
    end
  end

  logic [WORD_SYMS-1:0][15:0] theta_r;
  logic [WORD_SYMS-1:0][31:0] ramp_mid_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      theta_r[s]    <= ph_anchor_r[2][s] + ramp_r[s][31:16];
      ramp_mid_r[s] <= ramp_r[s] + ap_mid_step_d_r[s];
    end
  end

  logic [WORD_SYMS-1:0][15:0] theta_d_r;
  logic [WORD_SYMS-1:0][15:0] theta_mid_r;

  always_ff @(posedge i_clk) begin
    theta_d_r <= theta_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      theta_mid_r[s] <= ph_anchor_r[3][s] + ramp_mid_r[s][31:16];
    end
  end

  // hold across symbols outside a frame
  logic                                 hd_valid;
  sym_t     [ WORD_PTS-1:0]             hd_pts;
  sym_tag_t [WORD_SYMS-1:0]             hd_tags;
  logic     [  BEATS_W-1:0]             hd_beats;
  logic     [WORD_SYMS-1:0]             hd_hold;
  logic     [WORD_SYMS-1:0][GAIN_W-1:0] hd_gain;
  logic                                 hd_miss;
  logic                                 hd_enable;

  assign hd_valid  = ph_valid_r[PHASE_STAGES-1];
  assign hd_pts    = ph_pts_r[PHASE_STAGES-1];
  assign hd_tags   = ph_tags_r[PHASE_STAGES-1];
  assign hd_beats  = ph_beats_r[PHASE_STAGES-1];
  assign hd_hold   = ph_hold_r[PHASE_STAGES-1];
  assign hd_gain   = ph_gain_r[PHASE_STAGES-1];
  assign hd_miss   = ph_miss_r[PHASE_STAGES-1];
  assign hd_enable = ph_enable_r[PHASE_STAGES-1];

  logic [         15:0]             last_theta_r;
  logic [         15:0]             last_theta_mid_r;
  logic [   GAIN_W-1:0]             last_gain_r;
  logic [WORD_SYMS-1:0][      15:0] use_theta;
  logic [WORD_SYMS-1:0][      15:0] use_theta_mid;
  logic [WORD_SYMS-1:0][GAIN_W-1:0] use_gain;

  always_comb begin
    logic [      15:0] theta;
    logic [      15:0] theta_mid;
    logic [GAIN_W-1:0] gain;
    theta     = last_theta_r;
    theta_mid = last_theta_mid_r;
    gain      = last_gain_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (!hd_hold[s]) begin
        theta     = theta_d_r[s];
        theta_mid = theta_mid_r[s];
        gain      = hd_gain[s];
      end
      use_theta[s]     = hd_enable ? theta : '0;
      use_theta_mid[s] = hd_enable ? theta_mid : '0;
      use_gain[s]      = hd_enable ? gain : UNITY_GAIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_theta_r     <= '0;
      last_theta_mid_r <= '0;
      last_gain_r      <= UNITY_GAIN;
    end else if (hd_valid) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (!hd_hold[s]) begin
          last_theta_r     <= theta_d_r[s];
          last_theta_mid_r <= theta_mid_r[s];
          last_gain_r      <= hd_gain[s];
        end
      end
    end
  end

  // scaling and rotation
  rdm_carrier_rotate #(
      .WORD_PTS(WORD_PTS)
  ) u_rotate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (hd_valid),
      .i_pts      (hd_pts),
      .i_tags     (hd_tags),
      .i_beats    (hd_beats),
      .i_miss     (hd_miss),
      .i_theta    (use_theta),
      .i_theta_mid(use_theta_mid),
      .i_gain     (use_gain),
      .i_gain_sat (gain_sat),
      .i_zero_ref (zero_ref),
      .o_valid    (o_valid),
      .o_pts      (o_pts),
      .o_tags     (o_tags),
      .o_beats    (o_beats),
      .o_evt      (o_evt)
  );

`ifndef SYNTHESIS
  // the entries read by an output word are written and not yet reused
  function automatic logic entries_live();
    entries_live = 1'b1;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (o1_word_r.line[s] != LINE_HOLD
          && o1_entry[o1_word_r.upper[s]].seq
             != (o1_word_r.upper[s] ? o1_word_r.entry_hi : o1_word_r.entry)) begin
        entries_live = 1'b0;
      end
    end
  endfunction

  a_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o1_valid_r |-> entries_live());

  // the delay line is read and written on alternate words
  a_delay_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid |=> dl_odd_r != $past(
      dl_odd_r
  ));
`endif

endmodule
