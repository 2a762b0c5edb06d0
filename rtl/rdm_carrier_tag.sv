module rdm_carrier_tag
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
#(
    parameter int WORD_PTS = GW_WORD_PTS
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  frame_cfg_t  [           1:0]          i_frame_cfg,
    input  logic                                  i_valid,
    input  sym_t        [  WORD_PTS-1:0]          i_pts,
    input  sym_tag_t    [ WORD_SYMS-1:0]          i_tags,
    input  logic        [   BEATS_W-1:0]          i_beats,
    input  logic        [    FREQ_W-1:0]          i_freq,
    input  logic        [STEP_TOP_W-1:0]          i_step_top,
    input  logic                                  i_interp_en,
    output logic                                  o_valid,
    output sym_t        [  WORD_PTS-1:0]          o_pts,
    output sym_tag_t    [ WORD_SYMS-1:0]          o_tags,
    output logic        [   BEATS_W-1:0]          o_beats,
    output line_e       [ WORD_SYMS-1:0]          o_line,
    output logic        [ WORD_SYMS-1:0]          o_upper,
    output logic        [     SEQ_W-1:0]          o_entry,
    output logic        [     SEQ_W-1:0]          o_entry_hi,
    output logic        [ APPLIED_W-1:0]          o_applied,
    output logic        [ APPLIED_W-1:0]          o_applied_freq,
    output logic                                  o_ref_valid,
    output logic signed [     SUM_W-1:0]          o_ref_re,
    output logic signed [     SUM_W-1:0]          o_ref_im,
    output ref_meta_t                             o_ref_meta,
    output logic                                  o_known_valid,
    output logic        [ WORD_SYMS-1:0][Z_W-1:0] o_known_re,
    output logic        [ WORD_SYMS-1:0][Z_W-1:0] o_known_im,
    output logic        [ WORD_SYMS-1:0]          o_known,
    output logic                                  o_sof_any,
    output logic                                  o_sof_in_step,
    output logic        [WORD_IDX_W-1:0]          o_sof_at
);

  localparam int PTS_PER_SYM = WORD_PTS / WORD_SYMS;
  localparam int KPOS_W = UW_LEN_W;
  localparam int PIDX_W = 5;
  localparam int SYM_IDX_W = WORD_IDX_W;
  localparam logic [KPOS_W-1:0] KPOS_ONE = KPOS_W'(1'b1);
  localparam logic [KPOS_W:0] KPOS_WORD = (KPOS_W + 1)'(WORD_SYMS);
  localparam logic [POS_W-1:0] POS_WORD = POS_W'(WORD_SYMS);
  localparam logic [KPOS_W-1:0] UW_LIMIT = KPOS_W'(UW_MAX);
  localparam logic [BLOCK_LEN_W-1:0] PILOT_LEN = BLOCK_LEN_W'(PILOT_SYMS);
  localparam logic signed [Z_W-1:0] Z_ZERO = '0;

  // quarter turn of each pilot symbol, symbol 0 in the low bits
  localparam logic [2*PILOT_SYMS-1:0] PILOT_QUARTERS = {
    2'd3,
    2'd2,
    2'd0,
    2'd1,
    2'd2,
    2'd0,
    2'd1,
    2'd3,
    2'd1,
    2'd3,
    2'd2,
    2'd0,
    2'd0,
    2'd1,
    2'd3,
    2'd2,
    2'd1,
    2'd0,
    2'd2,
    2'd3,
    2'd0,
    2'd2,
    2'd3,
    2'd1,
    2'd3,
    2'd1,
    2'd0,
    2'd2,
    2'd2,
    2'd3,
    2'd1,
    2'd0
  };

  // symbol classes
  logic [WORD_SYMS-1:0]             in_uw;
  logic [WORD_SYMS-1:0]             in_pilot;
  logic [WORD_SYMS-1:0]             in_hdr;
  logic [WORD_SYMS-1:0]             in_hdr_known;
  logic [WORD_SYMS-1:0]             in_data;
  logic [WORD_SYMS-1:0]             in_none;
  logic [WORD_SYMS-1:0]             in_sof;
  logic [WORD_SYMS-1:0]             in_pilot_en;
  logic [WORD_SYMS-1:0][KPOS_W-1:0] in_uw_len;
  logic [WORD_SYMS-1:0][UW_MAX-1:0] in_uw_bits;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      in_uw[s]        = i_tags[s].field == FLD_UW;
      in_pilot[s]     = i_tags[s].field == FLD_PILOT;
      in_hdr[s]       = i_tags[s].field == FLD_HDR;
      in_hdr_known[s] = in_hdr[s] && i_tags[s].hdr_known;
      in_data[s]      = i_tags[s].field == FLD_DATA || i_tags[s].field == FLD_DROP;
      in_none[s]      = !(in_uw[s] || in_pilot[s] || in_hdr[s] || in_data[s]);
      in_sof[s]       = i_tags[s].sof;
      in_pilot_en[s]  = i_frame_cfg[i_tags[s].bank].pilot_en;
      in_uw_len[s]    = i_frame_cfg[i_tags[s].bank].uw_len;
      in_uw_bits[s]   = i_frame_cfg[i_tags[s].bank].uw;
    end
  end

  // frame position and pilot index
  logic [   KPOS_W-1:0]             kpos_r;
  logic [   PIDX_W-1:0]             pidx_r;
  logic [    POS_W-1:0]             pos_r;
  logic                             sof_any;
  logic [SYM_IDX_W-1:0]             sof_at;
  logic [WORD_SYMS-1:0][KPOS_W-1:0] kpos;
  logic [WORD_SYMS-1:0]             block_end;
  logic [WORD_SYMS-1:0][PIDX_W-1:0] pidx_sym;
  logic [   PIDX_W-1:0]             pilot_count;
  logic [   KPOS_W-1:0]             kpos_nxt;
  logic [   PIDX_W-1:0]             pidx_nxt;
  logic [     KPOS_W:0]             kpos_word;

  always_comb begin
    sof_any = 1'b0;
    sof_at  = '0;
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      if (in_sof[s]) begin
        sof_any = 1'b1;
        sof_at  = SYM_IDX_W'(unsigned'(s));
      end
    end
  end

  always_comb begin
    logic [PIDX_W-1:0] count;
    logic [PIDX_W-1:0] pidx;
    logic [KPOS_W:0] run;
    logic [SYM_IDX_W-1:0] index;
    count = '0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      index = SYM_IDX_W'(unsigned'(s));
      run   = {1'b0, kpos_r} + (KPOS_W + 1)'(index);
      if (sof_any && index >= sof_at) begin
        kpos[s] = KPOS_W'(index - sof_at);
      end else if (run[KPOS_W]) begin
        kpos[s] = '1;
      end else begin
        kpos[s] = run[KPOS_W-1:0];
      end
      pidx = pidx_r + count;
      pidx_sym[s] = pidx;
      count = count + PIDX_W'(in_pilot[s]);
      block_end[s] = (in_uw[s] && kpos[s] == in_uw_len[s] - KPOS_ONE) || (in_pilot[s] && pidx == '1);
    end
    pilot_count = count;
  end

  assign kpos_word = {1'b0, kpos_r} + KPOS_WORD;

  always_comb begin
    if (sof_any) begin
      kpos_nxt = KPOS_W'(KPOS_WORD - (KPOS_W + 1)'(sof_at));
      pidx_nxt = '0;
    end else begin
      kpos_nxt = kpos_word[KPOS_W] ? '1 : kpos_word[KPOS_W-1:0];
      pidx_nxt = pidx_r + pilot_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kpos_r <= '0;
      pidx_r <= '0;
      pos_r  <= '0;
    end else if (i_valid) begin
      kpos_r <= kpos_nxt;
      pidx_r <= pidx_nxt;
      pos_r  <= pos_r + POS_WORD;
    end
  end

  // frame length and the start it predicts
  logic             sof_bank;
  logic [POS_W-1:0] sof_pos;
  logic             sof_in_step;
  logic             in_step_r;

  assign sof_bank = i_tags[sof_at].bank;
  assign sof_pos  = {pos_r[POS_W-1:SYM_IDX_W], sof_at};

  rdm_carrier_tag_start u_start (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_sof_any     (sof_any),
      .i_sof_pos     (sof_pos),
      .i_uw_len      (i_frame_cfg[sof_bank].uw_len),
      .i_data_len    (i_frame_cfg[sof_bank].data_len),
      .i_pilot_en    (i_frame_cfg[sof_bank].pilot_en),
      .i_pilot_code  (i_frame_cfg[sof_bank].pilot_code),
      .o_in_step     (sof_in_step),
      .o_last_in_step(in_step_r)
  );

  // frame before the latest start, the one that a slip found at its unique word damaged
  logic [FRAME_ID_W-1:0] last_id_r;
  logic [FRAME_ID_W-1:0] prev_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_id_r <= '0;
      prev_id_r <= '0;
    end else if (i_valid) begin
      last_id_r <= i_tags[WORD_SYMS-1].frame_id;
      if (sof_any) begin
        prev_id_r <= sof_at == '0 ? last_id_r : i_tags[sof_at-SYM_IDX_W'(1'b1)].frame_id;
      end
    end
  end

  // parity of the frame index, kept past the saturation of kpos
  logic sof_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sof_parity_r <= 1'b0;
    end else if (i_valid && sof_any) begin
      sof_parity_r <= sof_at[0];
    end
  end

  // known-symbol removal
  logic signed [Z_W-1:0] z_re[WORD_SYMS];
  logic signed [Z_W-1:0] z_im[WORD_SYMS];

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      logic signed [Z_W-1:0] u;
      logic signed [Z_W-1:0] v;
      logic                  flip;
      logic                  odd;
      logic        [    1:0] quarter;
      u = Z_W'(i_pts[s*PTS_PER_SYM].re) + Z_W'(i_pts[s*PTS_PER_SYM].im);
      v = Z_W'(i_pts[s*PTS_PER_SYM].im) - Z_W'(i_pts[s*PTS_PER_SYM].re);
      odd  = 1'(unsigned'(s)) ^ (sof_any && SYM_IDX_W'(unsigned'(s)) >= sof_at ? sof_at[0] : sof_parity_r);
      flip = 1'b0;
      if (in_uw[s]) begin
        flip    = kpos[s] < UW_LIMIT && in_uw_bits[s][kpos[s][KPOS_W-2:0]];
        quarter = {1'b0, kpos[s][0]};
      end else if (in_hdr[s]) begin
        flip    = i_tags[s].hdr_bit;
        quarter = {1'b0, odd};
      end else if (in_pilot[s]) begin
        quarter = PILOT_QUARTERS[2*pidx_sym[s]+:2];
      end else begin
        quarter = 2'd0;
      end
      // times (-j)^quarter, then the sign of the bit
      case (quarter)
        2'd0: begin
          z_re[s] = u;
          z_im[s] = v;
        end
        2'd1: begin
          z_re[s] = v;
          z_im[s] = -u;
        end
        2'd2: begin
          z_re[s] = -u;
          z_im[s] = -v;
        end
        default: begin
          z_re[s] = -v;
          z_im[s] = u;
        end
      endcase
      if (flip) begin
        z_re[s] = -z_re[s];
        z_im[s] = -z_im[s];
      end
    end
  end

  // pilot interpolation is chosen once per frame, at its start
  logic                 frame_interp_r;
  logic [WORD_SYMS-1:0] in_uw_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_interp_r <= 1'b0;
    end else if (i_valid && sof_any) begin
      frame_interp_r <= i_interp_en;
    end
  end

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      logic interp;
      interp = sof_any && SYM_IDX_W'(unsigned'(s)) >= sof_at ? i_interp_en : frame_interp_r;
      in_uw_line[s] = in_pilot_en[s] && !interp && (in_pilot[s] || in_data[s]);
    end
  end

  // stage 1
  logic                                         s1_valid_r;
  sym_t        [ WORD_PTS-1:0]                  s1_pts_r;
  sym_tag_t    [WORD_SYMS-1:0]                  s1_tags_r;
  logic        [  BEATS_W-1:0]                  s1_beats_r;
  logic signed [      Z_W-1:0]                  s1_z_re_r        [WORD_SYMS];
  logic signed [      Z_W-1:0]                  s1_z_im_r        [WORD_SYMS];
  logic        [WORD_SYMS-1:0]                  s1_block_r;
  logic        [WORD_SYMS-1:0]                  s1_uw_r;
  logic        [WORD_SYMS-1:0]                  s1_none_r;
  logic        [WORD_SYMS-1:0]                  s1_data_r;
  logic        [WORD_SYMS-1:0]                  s1_pilot_en_r;
  logic        [WORD_SYMS-1:0]                  s1_uw_line_r;
  logic        [WORD_SYMS-1:0]                  s1_known_r;
  logic        [WORD_SYMS-1:0]                  s1_end_r;
  logic                                         s1_sof_any_r;
  logic                                         s1_sof_in_step_r;
  logic        [SYM_IDX_W-1:0]                  s1_sof_at_r;
  logic        [    POS_W-1:0]                  s1_pos_r;
  logic                                         s1_in_step_r;
  logic        [WORD_SYMS-1:0][BLOCK_LEN_W-1:0] s1_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  // applied frequency per half-symbol, i_freq times the step in two partial products
  localparam int PART_W = 16 + STEP_TOP_W;

  logic [APPLIED_W-1:0] s1_freq_high_r;
  logic [   PART_W-1:0] s1_freq_low_r;

  // the high product is only needed modulo 2^32
  always_ff @(posedge i_clk) begin
    s1_freq_high_r <= APPLIED_W'(unsigned'(PART_W'(signed'(i_freq[FREQ_W-1:16]))
                                           * PART_W'(signed'({1'b0, i_step_top}))));
    s1_freq_low_r <= PART_W'(i_freq[15:0]) * PART_W'(i_step_top);
  end

  always_ff @(posedge i_clk) begin
    s1_pts_r         <= i_pts;
    s1_tags_r        <= i_tags;
    s1_beats_r       <= i_beats;
    s1_block_r       <= in_uw | in_pilot;
    s1_uw_r          <= in_uw;
    s1_none_r        <= in_none;
    s1_data_r        <= in_data;
    s1_pilot_en_r    <= in_pilot_en;
    s1_uw_line_r     <= in_uw_line;
    s1_known_r       <= in_uw | in_hdr_known;
    s1_end_r         <= block_end;
    s1_sof_any_r     <= sof_any;
    s1_sof_in_step_r <= sof_in_step;
    s1_sof_at_r      <= sof_at;
    s1_pos_r         <= pos_r;
    s1_in_step_r     <= in_step_r;
    for (int s = 0; s < WORD_SYMS; s++) begin
      s1_z_re_r[s] <= z_re[s];
      s1_z_im_r[s] <= z_im[s];
      s1_len_r[s]  <= in_uw[s] ? in_uw_len[s] : PILOT_LEN;
    end
  end

  // block end, accumulation masks and lines
  logic                       end_any;
  logic                       end_numbered;
  logic  [SYM_IDX_W-1:0]      end_at;
  logic  [WORD_SYMS-1:0]      close_mask;
  logic  [WORD_SYMS-1:0]      open_mask;
  logic  [WORD_SYMS-1:0][1:0] rel;
  logic  [          1:0]      rel_low;
  line_e [WORD_SYMS-1:0]      line;
  logic  [WORD_SYMS-1:0]      upper;
  logic                       none_before_end;
  logic                       none_after_end;

  always_comb begin
    end_any = 1'b0;
    end_at  = '0;
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      if (s1_end_r[s]) begin
        end_any = 1'b1;
        end_at  = SYM_IDX_W'(unsigned'(s));
      end
    end
  end

  // a pilot block of a frame without interpolation takes no table entry
  assign end_numbered = end_any && !s1_uw_line_r[end_at];

  always_comb begin
    logic                 any_zero;
    logic                 any_one;
    logic                 after_end;
    logic                 after_sof;
    logic [SYM_IDX_W-1:0] index;
    none_before_end = 1'b0;
    none_after_end  = 1'b0;
    any_zero        = 1'b0;
    any_one         = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      index = SYM_IDX_W'(unsigned'(s));
      after_end = end_any && index > end_at;
      after_sof = s1_sof_any_r && index >= s1_sof_at_r;
      close_mask[s] = s1_block_r[s] && end_any && !after_end;
      open_mask[s]  = s1_block_r[s] && (end_any ? after_end : 1'b1)
                    && (s1_sof_any_r ? after_sof : 1'b1);
      rel[s] = 2'(s1_block_r[s]) + 2'(after_end && end_numbered);
      if (s1_none_r[s]) begin
        line[s] = LINE_HOLD;
      end else if (s1_uw_line_r[s]) begin
        line[s] = LINE_BACK;
      end else if (s1_data_r[s] && s1_pilot_en_r[s]) begin
        line[s] = LINE_FWD;
      end else begin
        line[s] = LINE_BACK;
      end
      if (!s1_none_r[s]) begin
        any_zero = any_zero || rel[s] == 2'd0;
        any_one  = any_one || rel[s] == 2'd1;
      end
      none_before_end = none_before_end || (s1_none_r[s] && !after_end);
      none_after_end  = none_after_end || (s1_none_r[s] && after_end);
    end
    rel_low = any_zero ? 2'd0 : (any_one ? 2'd1 : 2'd2);
  end

  // reference numbering
  logic [SEQ_W-1:0] ref_seq_r;
  logic [SEQ_W-1:0] uw_seq_r;
  logic             gap_r;
  logic [POS_W-1:0] end_pos;
  logic [POS_W-1:0] center;
  logic             end_uw;

  assign end_uw  = s1_uw_r[end_at];
  assign end_pos = s1_pos_r + POS_W'(end_at);
  assign center  = POS_W'({end_pos, 1'b1}) - POS_W'(s1_len_r[end_at]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_seq_r <= '0;
      uw_seq_r  <= '0;
      gap_r     <= 1'b1;
    end else if (s1_valid_r) begin
      ref_seq_r <= ref_seq_r + SEQ_W'(end_numbered);
      gap_r     <= end_any ? none_after_end : gap_r || (|s1_none_r);
      if (end_any && end_uw) begin
        uw_seq_r <= ref_seq_r;
      end
    end
  end

  // entry of every symbol, at most two per word
  logic [WORD_SYMS-1:0][SEQ_W-1:0] sym_entry;
  logic [    SEQ_W-1:0]            entry_first;
  logic [    SEQ_W-1:0]            entry_last;

  always_comb begin
    entry_first = ref_seq_r - SEQ_W'(1'b1) + SEQ_W'(rel_low);
    entry_last  = entry_first;
    for (int s = 0; s < WORD_SYMS; s++) begin
      sym_entry[s] = s1_uw_line_r[s] ? uw_seq_r : ref_seq_r - SEQ_W'(1'b1) + SEQ_W'(rel[s]);
    end
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      if (!s1_none_r[s]) begin
        entry_first = sym_entry[s];
      end
    end
    // the second entry is any other one, because a frame cut inside a pilot block ends on a
    // data symbol that reads the entry before the unfinished block
    for (int s = WORD_SYMS - 1; s >= 0; s--) begin
      if (!s1_none_r[s] && sym_entry[s] != entry_first) begin
        entry_last = sym_entry[s];
      end
    end
    for (int s = 0; s < WORD_SYMS; s++) begin
      upper[s] = !s1_none_r[s] && sym_entry[s] != entry_first;
    end
  end


  // stage 2
  logic                  s2_valid_r;
  logic signed [Z_W-1:0] s2_close_re_r[WORD_SYMS];
  logic signed [Z_W-1:0] s2_close_im_r[WORD_SYMS];
  logic signed [Z_W-1:0] s2_open_re_r [WORD_SYMS];
  logic signed [Z_W-1:0] s2_open_im_r [WORD_SYMS];
  logic                  s2_end_r;
  logic                  s2_restart_r;
  ref_meta_t             s2_meta_r;
  localparam int CENTER_W = BLOCK_LEN_W + 1;
  logic signed [CENTER_W-1:0] s2_center_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_end_r   <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_end_r   <= s1_valid_r && end_any;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pts   <= s1_pts_r;
    o_tags  <= s1_tags_r;
    o_beats <= s1_beats_r;
    o_line  <= line;
    o_upper <= upper;
    o_entry    <= entry_first;
    o_entry_hi <= entry_last;
    for (int s = 0; s < WORD_SYMS; s++) begin
      s2_close_re_r[s] <= close_mask[s] ? s1_z_re_r[s] : Z_ZERO;
      s2_close_im_r[s] <= close_mask[s] ? s1_z_im_r[s] : Z_ZERO;
      s2_open_re_r[s]  <= open_mask[s] ? s1_z_re_r[s] : Z_ZERO;
      s2_open_im_r[s]  <= open_mask[s] ? s1_z_im_r[s] : Z_ZERO;
    end
    s2_restart_r           <= end_any || s1_sof_any_r;
    s2_meta_r.seq          <= ref_seq_r;
    s2_meta_r.uw           <= end_uw;
    s2_meta_r.linked       <= !(gap_r || none_before_end);
    s2_meta_r.in_step      <= s1_in_step_r;
    s2_meta_r.center       <= center;
    s2_meta_r.distance     <= '0;
    s2_meta_r.uw_distance  <= '0;
    s2_meta_r.len          <= s1_len_r[end_at];
    s2_meta_r.applied      <= '0;
    s2_meta_r.base_advance <= '0;
    s2_meta_r.base_freq    <= '0;
    s2_meta_r.frame_id     <= end_uw ? prev_id_r : s1_tags_r[end_at].frame_id;
    s2_meta_r.interp       <= end_uw ? frame_interp_r : !s1_uw_line_r[end_at];
    s2_center_offset_r     <= signed'(CENTER_W'({end_at, 1'b1}) - CENTER_W'(s1_len_r[end_at]));
  end

  assign o_valid = s2_valid_r;

  // applied phase at the first half-symbol of every word
  logic [APPLIED_W-1:0] s2_freq_r;
  logic [APPLIED_W-1:0] applied_r;

  always_ff @(posedge i_clk) begin
    s2_freq_r <= s1_freq_high_r + APPLIED_W'(s1_freq_low_r >> 16);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      applied_r <= '0;
    end else if (s2_valid_r) begin
      applied_r <= applied_r + (s2_freq_r << 4);
    end
  end

  assign o_applied      = applied_r;
  assign o_applied_freq = s2_freq_r;

  // known symbols for the frequency estimator
  assign o_known_valid  = s1_valid_r;
  assign o_known        = s1_known_r;
  assign o_sof_any      = s1_sof_any_r;
  assign o_sof_in_step  = s1_sof_in_step_r;
  assign o_sof_at       = s1_sof_at_r;

  always_comb begin
    for (int s = 0; s < WORD_SYMS; s++) begin
      o_known_re[s] = unsigned'(s1_z_re_r[s]);
      o_known_im[s] = unsigned'(s1_z_im_r[s]);
    end
  end

  // block sums and reference metadata
  rdm_carrier_tag_sum u_sum (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (s2_valid_r),
      .i_end          (s2_end_r),
      .i_restart      (s2_restart_r),
      .i_meta         (s2_meta_r),
      .i_close_re     (s2_close_re_r),
      .i_close_im     (s2_close_im_r),
      .i_open_re      (s2_open_re_r),
      .i_open_im      (s2_open_im_r),
      .i_center_offset(s2_center_offset_r),
      .i_freq         (s2_freq_r),
      .i_applied      (applied_r),
      .o_ref_valid    (o_ref_valid),
      .o_ref_re       (o_ref_re),
      .o_ref_im       (o_ref_im),
      .o_ref_meta     (o_ref_meta)
  );

`ifndef SYNTHESIS
  // at most one frame start and one block end per word
  a_one_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(in_sof));

  // word positions stay aligned, so a frame start needs no adder
  a_pos_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_r[SYM_IDX_W-1:0] == '0);

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> $onehot0(s1_end_r));

  // every symbol of a word reads one of two neighbouring entries
  function automatic logic entries_adjacent();
    entries_adjacent = 1'b1;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (!s1_none_r[s] && rel[s] > rel_low + 2'd1) begin
        entries_adjacent = 1'b0;
      end
    end
  endfunction

  a_two_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> entries_adjacent());

  // the symbols of a word read two entries only
  function automatic logic entries_two();
    entries_two = 1'b1;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (!s1_none_r[s] && sym_entry[s] != entry_first && sym_entry[s] != entry_last) begin
        entries_two = 1'b0;
      end
    end
  endfunction

  a_entries_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> entries_two());
`endif

endmodule
