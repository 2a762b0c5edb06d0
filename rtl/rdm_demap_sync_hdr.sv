module rdm_demap_sync_hdr
  import rdm_pkg::*;
  import rdm_demap_sync_pkg::*;
#(
    parameter  int POS_W  = 16,
    localparam int ACC_W  = 22,
    localparam int CODE_W = 2 * HDR_BITS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_en,
    input  logic        [   POS_W-1:0] i_pos,
    input  rail_t                      i_re         [WORD_SYMS],
    input  rail_t                      i_im         [WORD_SYMS],
    input  logic        [   POS_W-1:0] i_frame_index[WORD_SYMS],
    input  logic                       i_live,
    input  logic        [   POS_W-1:0] i_start,
    input  logic        [UW_LEN_W-1:0] i_len,
    input  logic signed [        15:0] i_omega,
    input  logic        [         1:0] i_refine,
    input  rail_t                      i_term_re    [WORD_SYMS],
    input  rail_t                      i_term_im    [WORD_SYMS],
    input  logic                       i_first,
    input  logic                       i_ref_end,
    input  logic signed [        15:0] i_ref_re,
    input  logic signed [        15:0] i_ref_im,
    input  logic                       i_dec_valid,
    input  logic        [  CODE_W-1:0] i_dec_code,
    input  logic                       i_dec_ok,
    output logic                       o_hdr_valid,
    output logic        [  CODE_W-1:0] o_hdr_code,
    output logic                       o_hdr_live,
    output logic                       o_hdr_skip,
    output logic                       o_omega_valid,
    output logic signed [        15:0] o_omega
);

  localparam int PART_W = SYM_W + 3;
  localparam int HSUM_W = SYM_W + 2;
  localparam int MULT_W = 16;
  localparam int SLOT_W = $clog2(CODE_W);
  localparam int HDR_POS_W = 7;
  localparam int DIST_W = 7;
  localparam int RES_W = 24;
  localparam int ATAN_IN_W = 18;
  localparam int HOLD = 14;
  localparam int HOLD_TO_CODE = 7;
  localparam int GEAR_MAX = 5;
  localparam int GEAR_W = 3;
  localparam int TAGS = 3;
  localparam logic [3:0] LOCK_SHIFT = 4'd8;
  localparam int CROSS_SHIFT = 2 * MULT_W + 1 - ATAN_IN_W;
  localparam logic signed [2*MULT_W:0] CROSS_HALF = 1 <<< (CROSS_SHIFT - 1);
  localparam logic signed [PART_W-1:0] PART_ZERO = '0;


  // the header keeps its own frame once the next unique word is near
  logic [   POS_W-1:0] hdr_start_r;
  logic [UW_LEN_W-1:0] hdr_len_r;
  logic                hdr_live_r;
  logic                hdr_copy;
  logic                hdr_end;
  logic                hdr_skip;

  always_comb begin
    hdr_copy = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      if (i_live && i_frame_index[s] == $unsigned(POS_W'(WORD_SYMS))) begin
        hdr_copy = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_start_r <= '0;
      hdr_len_r   <= '0;
    end else if (i_en && hdr_copy) begin
      hdr_start_r <= i_start;
      hdr_len_r   <= i_len;
    end
  end

  // A frame copied while an earlier header is still open takes over the slicer. The open header
  // is given up and reported as a skip in step with its code bits, so that every loaded frame
  // keeps exactly one result, in order.
  assign hdr_skip = hdr_copy && hdr_live_r && !hdr_end;

  // header symbols are taken only for a copied frame, once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_live_r <= 1'b0;
    end else if (i_en && hdr_copy) begin
      hdr_live_r <= 1'b1;
    end else if (i_en && hdr_end) begin
      hdr_live_r <= 1'b0;
    end
  end

  // unique-word halves at full precision
  logic        [WORD_SYMS-1:0] half5_r;
  logic signed [   PART_W-1:0] half6_re_r   [2];
  logic signed [   PART_W-1:0] half6_im_r   [2];
  logic signed [   PART_W-1:0] whole6_re_r  [2];
  logic signed [   PART_W-1:0] whole6_im_r  [2];
  logic signed [    ACC_W-1:0] half_re_r;
  logic signed [    ACC_W-1:0] half_im_r;
  logic signed [    ACC_W-1:0] whole_re_r;
  logic signed [    ACC_W-1:0] whole_im_r;
  logic signed [    ACC_W-1:0] half_re_nxt;
  logic signed [    ACC_W-1:0] half_im_nxt;
  logic signed [    ACC_W-1:0] whole_re_nxt;
  logic signed [    ACC_W-1:0] whole_im_nxt;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        half5_r[s] <= i_frame_index[s] < POS_W'(i_len[UW_LEN_W-1:1]);
      end
      for (int h = 0; h < 2; h++) begin
        half6_re_r[h] <= (half5_r[4*h] ? PART_W'(i_term_re[4*h]) : PART_ZERO)
            + (half5_r[4*h+1] ? PART_W'(i_term_re[4*h+1]) : PART_ZERO)
            + (half5_r[4*h+2] ? PART_W'(i_term_re[4*h+2]) : PART_ZERO)
            + (half5_r[4*h+3] ? PART_W'(i_term_re[4*h+3]) : PART_ZERO);
        half6_im_r[h] <= (half5_r[4*h] ? PART_W'(i_term_im[4*h]) : PART_ZERO)
            + (half5_r[4*h+1] ? PART_W'(i_term_im[4*h+1]) : PART_ZERO)
            + (half5_r[4*h+2] ? PART_W'(i_term_im[4*h+2]) : PART_ZERO)
            + (half5_r[4*h+3] ? PART_W'(i_term_im[4*h+3]) : PART_ZERO);
        whole6_re_r[h] <= (PART_W'(i_term_re[4*h]) + PART_W'(i_term_re[4*h+1]))
            + (PART_W'(i_term_re[4*h+2]) + PART_W'(i_term_re[4*h+3]));
        whole6_im_r[h] <= (PART_W'(i_term_im[4*h]) + PART_W'(i_term_im[4*h+1]))
            + (PART_W'(i_term_im[4*h+2]) + PART_W'(i_term_im[4*h+3]));
      end
    end
  end

  assign half_re_nxt = (i_first ? ACC_W'(0) : half_re_r)
      + (ACC_W'(half6_re_r[0]) + ACC_W'(half6_re_r[1]));
  assign half_im_nxt = (i_first ? ACC_W'(0) : half_im_r)
      + (ACC_W'(half6_im_r[0]) + ACC_W'(half6_im_r[1]));
  assign whole_re_nxt = (i_first ? ACC_W'(0) : whole_re_r)
      + (ACC_W'(whole6_re_r[0]) + ACC_W'(whole6_re_r[1]));
  assign whole_im_nxt = (i_first ? ACC_W'(0) : whole_im_r)
      + (ACC_W'(whole6_im_r[0]) + ACC_W'(whole6_im_r[1]));

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      half_re_r  <= half_re_nxt;
      half_im_r  <= half_im_nxt;
      whole_re_r <= whole_re_nxt;
      whole_im_r <= whole_im_nxt;
    end
  end

  // Frame results, one set per frame tag. Three sets are kept because the last
  // code bits of a frame leave the hold after the unique word of the frame after
  // next has ended when frames are near their minimum length.
  logic        [         1:0] tag_r;
  logic        [         1:0] tag_next;
  logic signed [  MULT_W-1:0] ref_re_r      [TAGS];
  logic signed [  MULT_W-1:0] ref_im_r      [TAGS];
  logic signed [   ACC_W-1:0] whole_re_tag_r[TAGS];
  logic signed [   ACC_W-1:0] whole_im_tag_r[TAGS];
  logic signed [        15:0] coarse_tag_r  [TAGS];
  logic        [         1:0] refine_tag_r  [TAGS];
  logic        [UW_LEN_W-1:0] len_tag_r     [TAGS];
  logic signed [   ACC_W-1:0] first_re_r;
  logic signed [   ACC_W-1:0] first_im_r;
  logic signed [   ACC_W-1:0] second_re_r;
  logic signed [   ACC_W-1:0] second_im_r;
  logic        [         1:0] refine_r;
  logic        [UW_LEN_W-1:0] len_r;
  logic                       snap_r;

  assign tag_next = (tag_r == $unsigned(2'(TAGS - 1))) ? 2'd0 : tag_r + 2'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r  <= '0;
      snap_r <= 1'b0;
    end else begin
      snap_r <= i_en && i_ref_end;
      if (i_en && i_ref_end) begin
        tag_r <= tag_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && i_ref_end) begin
      ref_re_r[tag_next]       <= i_ref_re;
      ref_im_r[tag_next]       <= i_ref_im;
      whole_re_tag_r[tag_next] <= whole_re_nxt;
      whole_im_tag_r[tag_next] <= whole_im_nxt;
      coarse_tag_r[tag_next]   <= i_omega;
      refine_tag_r[tag_next]   <= i_refine;
      len_tag_r[tag_next]      <= i_len;
      first_re_r               <= half_re_nxt;
      first_im_r               <= half_im_nxt;
      second_re_r              <= whole_re_nxt - half_re_nxt;
      second_im_r              <= whole_im_nxt - half_im_nxt;
      refine_r                 <= i_refine;
      len_r                    <= i_len;
    end
  end

  // residual frequency from the phase step between the two halves, after a
  // common shift that takes the larger half to 15 magnitude bits
  logic                        norm_valid_r;
  logic signed [   MULT_W-1:0] norm_a_re_r;
  logic signed [   MULT_W-1:0] norm_a_im_r;
  logic signed [   MULT_W-1:0] norm_b_re_r;
  logic signed [   MULT_W-1:0] norm_b_im_r;
  logic                        step_valid_r;
  logic signed [ 2*MULT_W-1:0] step_rr_r;
  logic signed [ 2*MULT_W-1:0] step_ii_r;
  logic signed [ 2*MULT_W-1:0] step_ir_r;
  logic signed [ 2*MULT_W-1:0] step_ri_r;
  logic                        cross_valid_r;
  logic signed [ATAN_IN_W-1:0] cross_re_r;
  logic signed [ATAN_IN_W-1:0] cross_im_r;
  logic                        step_angle_valid;
  logic signed [         15:0] step_angle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r  <= 1'b0;
      step_valid_r  <= 1'b0;
      cross_valid_r <= 1'b0;
    end else begin
      norm_valid_r  <= snap_r;
      step_valid_r  <= norm_valid_r;
      cross_valid_r <= step_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [NORM_TOP_W-1:0] top;
    top = norm_top(
      NORM_IN_W'(first_re_r),
      NORM_IN_W'(first_im_r),
      NORM_IN_W'(second_re_r),
      NORM_IN_W'(second_im_r)
    );
    norm_a_re_r <= normalize(NORM_IN_W'(first_re_r), top);
    norm_a_im_r <= normalize(NORM_IN_W'(first_im_r), top);
    norm_b_re_r <= normalize(NORM_IN_W'(second_re_r), top);
    norm_b_im_r <= normalize(NORM_IN_W'(second_im_r), top);
  end

  always_ff @(posedge i_clk) begin
    step_rr_r <= norm_b_re_r * norm_a_re_r;
    step_ii_r <= norm_b_im_r * norm_a_im_r;
    step_ir_r <= norm_b_im_r * norm_a_re_r;
    step_ri_r <= norm_b_re_r * norm_a_im_r;
  end

  always_ff @(posedge i_clk) begin
    logic signed [2*MULT_W:0] cross_re;
    logic signed [2*MULT_W:0] cross_im;
    cross_re = (2 * MULT_W + 1)'(step_rr_r) + (2 * MULT_W + 1)'(step_ii_r);
    cross_im = (2 * MULT_W + 1)'(step_ir_r) - (2 * MULT_W + 1)'(step_ri_r);
    cross_re_r <= ATAN_IN_W'((cross_re + CROSS_HALF) >>> CROSS_SHIFT);
    cross_im_r <= ATAN_IN_W'((cross_im + CROSS_HALF) >>> CROSS_SHIFT);
  end

  rdm_demap_sync_atan #(
      .IN_W(ATAN_IN_W)
  ) u_step_atan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cross_valid_r),
      .i_re   (cross_re_r),
      .i_im   (cross_im_r),
      .o_valid(step_angle_valid),
      .o_angle(step_angle)
  );

  // residual in 2^-24 turn per symbol, with a gain that halves on every
  // confirmed frame in lock down to 2^-GEAR_MAX
  logic                     residual_valid_r;
  logic signed [ RES_W-1:0] residual_r       [TAGS];
  logic        [GEAR_W-1:0] gear_tag_r       [TAGS];
  logic        [       1:0] residual_tag_r;
  logic        [GEAR_W-1:0] gear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gear_r <= $unsigned(GEAR_W'(GEAR_MAX));
    end else if (step_angle_valid) begin
      if (refine_r == REFINE_FULL) begin
        gear_r <= $unsigned(GEAR_W'(1));
      end else if (refine_r == REFINE_LOCK && gear_r != $unsigned(GEAR_W'(GEAR_MAX))) begin
        gear_r <= gear_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      residual_valid_r <= 1'b0;
    end else begin
      residual_valid_r <= step_angle_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_angle_valid) begin
      logic signed [RES_W+10:0] scaled;
      scaled = (RES_W + 11)'(step_angle) * (RES_W + 11)'($signed({1'b0, RECIP[len_r]}));
      residual_tag_r <= tag_r;
      case (refine_r)
        REFINE_FULL: begin
          residual_r[tag_r] <= RES_W'(scaled >>> 8);
          gear_tag_r[tag_r] <= '0;
        end
        REFINE_LOCK: begin
          residual_r[tag_r] <= RES_W'(scaled >>> (LOCK_SHIFT + 4'(gear_r)));
          gear_tag_r[tag_r] <= gear_r;
        end
        default: begin
          residual_r[tag_r] <= '0;
          gear_tag_r[tag_r] <= '0;
        end
      endcase
    end
  end

  // a frame found by the search takes its unique-word estimate at once
  logic               found_valid;
  logic signed [15:0] found_omega;

  assign found_valid = residual_valid_r && refine_r == REFINE_FULL;
  assign found_omega = coarse_tag_r[residual_tag_r] + $signed(
      residual_r[residual_tag_r][RES_W-1:8]
  ) + $signed(
      {15'd0, residual_r[residual_tag_r][7]}
  );

  // header symbols with the pi/2 rotation removed
  rail_t                 hdr_re5_r   [WORD_SYMS];
  rail_t                 hdr_im5_r   [WORD_SYMS];
  logic  [WORD_SYMS-1:0] hdr_in;
  logic  [WORD_SYMS-1:0] done5_r;
  logic                  skip5_r;
  logic  [   SLOT_W-1:0] slot5_r     [WORD_SYMS];
  rail_t                 prev_re_r   [        3];
  rail_t                 prev_im_r   [        3];
  logic  [    POS_W-1:0] header_index[WORD_SYMS];

  always_comb begin
    hdr_end = 1'b0;
    for (int s = 0; s < WORD_SYMS; s++) begin
      header_index[s] = i_pos + $unsigned(POS_W'(s)) - hdr_start_r - POS_W'(hdr_len_r);
      hdr_in[s] = hdr_live_r && header_index[s] < $unsigned(POS_W'(HDR_SYMS));
      if (hdr_live_r && header_index[s] == $unsigned(POS_W'(HDR_SYMS - 1))) begin
        hdr_end = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done5_r <= '0;
      skip5_r <= 1'b0;
    end else if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        done5_r[s] <= hdr_in[s] && header_index[s][1:0] == 2'd3;
      end
      skip5_r <= hdr_skip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int s = 0; s < WORD_SYMS; s++) begin
        if (hdr_in[s]) begin
          if (header_index[s][0] ^ hdr_len_r[0]) begin
            hdr_re5_r[s] <= i_im[s];
            hdr_im5_r[s] <= -i_re[s];
          end else begin
            hdr_re5_r[s] <= i_re[s];
            hdr_im5_r[s] <= i_im[s];
          end
        end else begin
          hdr_re5_r[s] <= '0;
          hdr_im5_r[s] <= '0;
        end
        slot5_r[s] <= header_index[s][HDR_POS_W-1:2];
      end
      for (int i = 0; i < 3; i++) begin
        prev_re_r[i] <= hdr_re5_r[WORD_SYMS-3+i];
        prev_im_r[i] <= hdr_im5_r[WORD_SYMS-3+i];
      end
    end
  end

  // code bits completed in this word, at most two
  rail_t                       chain_re   [WORD_SYMS+3];
  rail_t                       chain_im   [WORD_SYMS+3];
  logic signed [   HSUM_W-1:0] group_re   [  WORD_SYMS];
  logic signed [   HSUM_W-1:0] group_im   [  WORD_SYMS];
  logic        [WORD_SYMS-1:0] group_live;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      chain_re[i] = prev_re_r[i];
      chain_im[i] = prev_im_r[i];
    end
    for (int s = 0; s < WORD_SYMS; s++) begin
      chain_re[s+3] = hdr_re5_r[s];
      chain_im[s+3] = hdr_im5_r[s];
    end
    for (int e = 0; e < WORD_SYMS; e++) begin
      group_re[e] = (HSUM_W'(chain_re[e]) + HSUM_W'(chain_re[e+1]))
          + (HSUM_W'(chain_re[e+2]) + HSUM_W'(chain_re[e+3]));
      group_im[e] = (HSUM_W'(chain_im[e]) + HSUM_W'(chain_im[e+1]))
          + (HSUM_W'(chain_im[e+2]) + HSUM_W'(chain_im[e+3]));
      group_live[e] = 1'b0;
      for (int i = 0; i < 4; i++) begin
        if (chain_re[e+i] != '0 || chain_im[e+i] != '0) begin
          group_live[e] = 1'b1;
        end
      end
    end
  end

  logic signed [MULT_W-1:0] bit_re6_r    [2];
  logic signed [MULT_W-1:0] bit_im6_r    [2];
  logic        [       1:0] bit_valid6_r;
  logic                     skip6_r;
  logic        [       1:0] bit_live6_r;
  logic        [SLOT_W-1:0] bit_slot6_r  [2];
  logic        [DIST_W-1:0] bit_span6_r  [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_valid6_r <= '0;
      skip6_r      <= 1'b0;
    end else if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        bit_valid6_r[b] <= |done5_r[4*b+:4];
      end
      skip6_r <= skip5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        bit_re6_r[b]   <= '0;
        bit_im6_r[b]   <= '0;
        bit_live6_r[b] <= 1'b0;
        bit_slot6_r[b] <= '0;
        bit_span6_r[b] <= '0;
      end
      for (int e = WORD_SYMS - 1; e >= 0; e--) begin
        if (done5_r[e]) begin
          bit_re6_r[e/4]   <= $signed(group_re[e][HSUM_W-1:HSUM_W-MULT_W]);
          bit_im6_r[e/4]   <= $signed(group_im[e][HSUM_W-1:HSUM_W-MULT_W]);
          bit_live6_r[e/4] <= group_live[e];
          bit_slot6_r[e/4] <= slot5_r[e];
          bit_span6_r[e/4] <= DIST_W'(hdr_len_r[UW_LEN_W-1:1]) + {slot5_r[e], 2'b10};
        end
      end
    end
  end

  // hold the code bits until the residual frequency is known
  typedef struct packed {
    logic                     valid;
    logic                     live;
    logic [1:0]               tag;
    logic [SLOT_W-1:0]        slot;
    logic [DIST_W-1:0]        span;
    logic signed [MULT_W-1:0] re;
    logic signed [MULT_W-1:0] im;
  } code_bit_t;

  typedef code_bit_t [1:0] code_pair_t;
  typedef logic [$bits(code_pair_t):0] hold_t;

  code_pair_t bits_in;
  code_pair_t bits_out;
  hold_t      hold_out;
  logic       skip_out;

  for (genvar b = 0; b < 2; b++) begin : g_bit_in
    assign bits_in[b] = '{
            valid: bit_valid6_r[b],
            live: bit_live6_r[b],
            tag: i_ref_end ? tag_next : tag_r,
            slot: bit_slot6_r[b],
            span: bit_span6_r[b],
            re: bit_re6_r[b],
            im: bit_im6_r[b]
        };
  end

  rdm_demap_sync_delay #(
      .WIDTH($bits(hold_t)),
      .DELAY(HOLD)
  ) u_hold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(i_en),
      .i_data({skip6_r, bits_in}),
      .o_data(hold_out)
  );

  // the hold line gives stale rows for its first HOLD words after reset
  logic [$clog2(HOLD+1)-1:0] hold_fill_r;
  logic                      hold_filled;

  assign hold_filled = hold_fill_r == $unsigned($clog2(HOLD + 1)'(HOLD));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_fill_r <= '0;
    end else if (i_en && !hold_filled) begin
      hold_fill_r <= hold_fill_r + 1'b1;
    end
  end

  always_comb begin
    bits_out = code_pair_t'(hold_out[$bits(code_pair_t)-1:0]);
    for (int b = 0; b < 2; b++) begin
      bits_out[b].valid = bits_out[b].valid && hold_filled;
    end
    skip_out = hold_out[$bits(code_pair_t)] && hold_filled;
  end

  // skips keep step with the code bits up to the codeword
  logic [HOLD_TO_CODE-1:0] skip_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_line_r <= '0;
    end else if (i_en) begin
      skip_line_r <= {skip_line_r[HOLD_TO_CODE-2:0], skip_out};
    end
  end

  // residual phase of each code bit relative to the unique-word centre
  code_pair_t       bit1_r;
  logic       [7:0] turn1_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit1_r[0].valid <= 1'b0;
      bit1_r[1].valid <= 1'b0;
    end else if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        logic signed [RES_W+DIST_W:0] phase;
        phase = (RES_W + DIST_W + 1)'(residual_r[bits_out[b].tag]) *
            (RES_W + DIST_W + 1)'($signed({1'b0, bits_out[b].span}));
        turn1_r[b] <= $unsigned(8'(phase >>> (RES_W - 8)));
      end
      bit1_r <= bits_out;
    end
  end

  code_pair_t bit2_r;
  phasor_t    rotation2_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit2_r[0].valid <= 1'b0;
      bit2_r[1].valid <= 1'b0;
    end else if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        rotation2_r[b] <= phasor(turn1_r[b]);
      end
      bit2_r <= bit1_r;
    end
  end

  code_pair_t               bit3_r;
  logic signed [PROD_W-1:0] rc3_r  [2];
  logic signed [PROD_W-1:0] is3_r  [2];
  logic signed [PROD_W-1:0] ic3_r  [2];
  logic signed [PROD_W-1:0] rs3_r  [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit3_r[0].valid <= 1'b0;
      bit3_r[1].valid <= 1'b0;
    end else if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        rc3_r[b] <= bit2_r[b].re * rotation2_r[b].c;
        is3_r[b] <= bit2_r[b].im * rotation2_r[b].s;
        ic3_r[b] <= bit2_r[b].im * rotation2_r[b].c;
        rs3_r[b] <= bit2_r[b].re * rotation2_r[b].s;
      end
      bit3_r <= bit2_r;
    end
  end

  code_pair_t bit4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit4_r[0].valid <= 1'b0;
      bit4_r[1].valid <= 1'b0;
    end else if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        bit4_r[b].valid <= bit3_r[b].valid;
        bit4_r[b].live  <= bit3_r[b].live;
        bit4_r[b].tag   <= bit3_r[b].tag;
        bit4_r[b].slot  <= bit3_r[b].slot;
        bit4_r[b].span  <= bit3_r[b].span;
        bit4_r[b].re    <= sat_rail((PROD_W + 1)'(rc3_r[b]) + (PROD_W + 1)'(is3_r[b]));
        bit4_r[b].im    <= sat_rail((PROD_W + 1)'(ic3_r[b]) - (PROD_W + 1)'(rs3_r[b]));
      end
    end
  end

  // projection on the unique-word phase
  logic signed [2*MULT_W-1:0] proj_re5_r   [2];
  logic signed [2*MULT_W-1:0] proj_im5_r   [2];
  logic        [         1:0] bit_valid5_r;
  logic        [         1:0] bit_live5_r;
  logic        [  SLOT_W-1:0] bit_slot5_r  [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_valid5_r <= '0;
    end else if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        proj_re5_r[b]   <= bit4_r[b].re * ref_re_r[bit4_r[b].tag];
        proj_im5_r[b]   <= bit4_r[b].im * ref_im_r[bit4_r[b].tag];
        bit_valid5_r[b] <= bit4_r[b].valid;
        bit_live5_r[b]  <= bit4_r[b].live;
        bit_slot5_r[b]  <= bit4_r[b].slot;
      end
    end
  end

  logic [       1:0] hard6_r;
  logic [       1:0] bit_valid6b_r;
  logic [       1:0] bit_live6b_r;
  logic [SLOT_W-1:0] bit_slot6b_r  [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_valid6b_r <= '0;
    end else if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        logic signed [2*MULT_W:0] sum;
        sum = (2 * MULT_W + 1)'(proj_re5_r[b]) + (2 * MULT_W + 1)'(proj_im5_r[b]);
        hard6_r[b] <= sum[2*MULT_W];
      end
      bit_valid6b_r <= bit_valid5_r;
      bit_live6b_r  <= bit_live5_r;
      bit_slot6b_r  <= bit_slot5_r;
    end
  end

  // codeword assembly
  logic [CODE_W-1:0] code_r;
  logic              last_r;
  logic              live_r;
  logic              live_nxt;

  // A header with every symbol zero slices to the all-zero codeword, which
  // decodes. The flag marks a header with any non-zero symbol.
  always_comb begin
    live_nxt = live_r;
    for (int b = 0; b < 2; b++) begin
      if (bit_valid6b_r[b]) begin
        live_nxt = (bit_slot6b_r[b] != '0 && live_nxt) || bit_live6b_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else if (i_en) begin
      live_r <= live_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= 1'b0;
    end else if (i_en) begin
      last_r <= 1'b0;
      for (int b = 0; b < 2; b++) begin
        if (bit_valid6b_r[b]) begin
          code_r[bit_slot6b_r[b]] <= hard6_r[b];
          if (bit_slot6b_r[b] == $unsigned(SLOT_W'(CODE_W - 1))) begin
            last_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hdr_valid <= 1'b0;
      o_hdr_skip  <= 1'b0;
    end else begin
      o_hdr_valid <= i_en && last_r;
      o_hdr_skip  <= i_en && skip_line_r[HOLD_TO_CODE-1];
    end
  end

  assign o_hdr_code = code_r;
  assign o_hdr_live = live_r;

  // refinement over unique word and decoded header
  logic               block_valid;
  logic signed [15:0] block_omega;

  rdm_demap_sync_refine u_refine (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_en),
      .i_bit_valid('{bit4_r[0].valid, bit4_r[1].valid}),
      .i_bit_slot ('{bit4_r[0].slot, bit4_r[1].slot}),
      .i_bit_tag  ('{bit4_r[0].tag, bit4_r[1].tag}),
      .i_bit_re   ('{bit4_r[0].re, bit4_r[1].re}),
      .i_bit_im   ('{bit4_r[0].im, bit4_r[1].im}),
      .i_last     (i_en && last_r),
      .i_dec_valid(i_dec_valid),
      .i_dec_code (i_dec_code),
      .i_dec_ok   (i_dec_ok),
      .i_whole_re (whole_re_tag_r),
      .i_whole_im (whole_im_tag_r),
      .i_coarse   (coarse_tag_r),
      .i_refine   (refine_tag_r),
      .i_len      (len_tag_r),
      .i_residual (residual_r),
      .i_gear     (gear_tag_r),
      .o_valid    (block_valid),
      .o_omega    (block_omega)
  );

  // a frame found by the search wins a clash, because its estimate replaces the old one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_omega_valid <= 1'b0;
    end else begin
      o_omega_valid <= found_valid || block_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_omega <= found_valid ? found_omega : block_omega;
  end

`ifndef SYNTHESIS
  // the residual of a frame must be known before its first code bit leaves the hold
  logic [TAGS-1:0] residual_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      residual_known_r <= '1;
    end else begin
      if (step_angle_valid) begin
        residual_known_r[tag_r] <= 1'b1;
      end
      if (i_en && i_ref_end) begin
        residual_known_r[tag_next] <= 1'b0;
      end
    end
  end

  a_residual_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && bits_out[0].valid |-> residual_known_r[bits_out[0].tag]);
  a_residual_in_time_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && bits_out[1].valid |-> residual_known_r[bits_out[1].tag]);
  a_hdr_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_valid |=> !o_hdr_valid);
  a_skip_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_skip |-> !o_hdr_valid);
`endif

endmodule
