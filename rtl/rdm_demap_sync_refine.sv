module rdm_demap_sync_refine
  import rdm_pkg::*;
  import rdm_demap_sync_pkg::*;
#(
    localparam int ACC_W  = 22,
    localparam int CODE_W = 2 * HDR_BITS,
    localparam int SLOT_W = $clog2(CODE_W),
    localparam int MULT_W = 16,
    localparam int RES_W  = 24,
    localparam int GEAR_W = 3,
    localparam int TAGS   = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_en,
    input  logic                       i_bit_valid[   2],
    input  logic        [  SLOT_W-1:0] i_bit_slot [   2],
    input  logic        [         1:0] i_bit_tag  [   2],
    input  logic signed [  MULT_W-1:0] i_bit_re   [   2],
    input  logic signed [  MULT_W-1:0] i_bit_im   [   2],
    input  logic                       i_last,
    input  logic                       i_dec_valid,
    input  logic        [  CODE_W-1:0] i_dec_code,
    input  logic                       i_dec_ok,
    input  logic signed [   ACC_W-1:0] i_whole_re [TAGS],
    input  logic signed [   ACC_W-1:0] i_whole_im [TAGS],
    input  logic signed [        15:0] i_coarse   [TAGS],
    input  logic        [         1:0] i_refine   [TAGS],
    input  logic        [UW_LEN_W-1:0] i_len      [TAGS],
    input  logic signed [   RES_W-1:0] i_residual [TAGS],
    input  logic        [  GEAR_W-1:0] i_gear     [TAGS],
    output logic                       o_valid,
    output logic signed [        15:0] o_omega
);

  localparam int GROUPS = 4;
  localparam int GROUP_BITS = CODE_W / GROUPS;
  localparam int GROUP_W = MULT_W + 3;
  localparam int BLOCK_W = ACC_W + 3;
  localparam int SPLIT_W = SLOT_W;
  localparam int RATE_W = 16;
  localparam int ATAN_IN_W = 18;
  localparam int BLOCK_BUSY = 13;
  localparam int CROSS_SHIFT = 2 * MULT_W + 1 - ATAN_IN_W;
  localparam logic signed [2*MULT_W:0] CROSS_HALF = 1 <<< (CROSS_SHIFT - 1);

  // first code bit of the second half, so that both halves hold about (L + 96) / 2 symbols
  function automatic logic [SPLIT_W-1:0] split_bit(input logic [UW_LEN_W-1:0] len);
    return SPLIT_W'((8'd100 - 8'(len)) >> 3);
  endfunction

  // 2^17 / (L + 96)
  typedef logic [RATE_W-1:0] block_recip_t[1<<UW_LEN_W];

  function automatic block_recip_t make_block_recip();
    block_recip_t table_value;
    for (int i = 0; i < (1 << UW_LEN_W); i++) begin
      table_value[i] = $unsigned(RATE_W'((131072 + (i + HDR_SYMS) / 2) / (i + HDR_SYMS)));
    end
    return table_value;
  endfunction

  localparam block_recip_t BLOCK_RECIP = make_block_recip();

  // rotated code bits of the last two headers, kept for the refinement
  logic signed [MULT_W-1:0] store_re_r    [2] [CODE_W];
  logic signed [MULT_W-1:0] store_im_r    [2] [CODE_W];
  logic        [       1:0] store_tag_r   [2];
  logic                     store_bank_r;
  logic                     decode_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_bank_r <= 1'b0;
    end else if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        if (i_bit_valid[b] && i_bit_slot[b] == $unsigned(SLOT_W'(CODE_W - 1))) begin
          store_bank_r <= ~store_bank_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int b = 0; b < 2; b++) begin
        if (i_bit_valid[b]) begin
          store_re_r[store_bank_r][i_bit_slot[b]] <= i_bit_re[b];
          store_im_r[store_bank_r][i_bit_slot[b]] <= i_bit_im[b];
          store_tag_r[store_bank_r]               <= i_bit_tag[b];
        end
      end
    end
  end

  // the decoder answers a fixed number of clocks after the codeword
  always_ff @(posedge i_clk) begin
    if (i_last) begin
      decode_bank_r <= ~store_bank_r;
    end
  end

  // known header symbols re-modulated, in two halves of unique word and header
  logic                      block1_valid_r;
  logic signed [GROUP_W-1:0] group1_re_r       [GROUPS][2];
  logic signed [GROUP_W-1:0] group1_im_r       [GROUPS][2];
  logic signed [  ACC_W-1:0] block1_whole_re_r;
  logic signed [  ACC_W-1:0] block1_whole_im_r;
  logic signed [       15:0] block1_coarse_r;
  logic signed [  RES_W-1:0] block1_residual_r;
  logic        [ GEAR_W-1:0] block1_gear_r;
  logic        [ RATE_W-1:0] block1_rate_r;
  logic        [        1:0] decode_tag;

  assign decode_tag = store_tag_r[decode_bank_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block1_valid_r <= 1'b0;
    end else begin
      block1_valid_r <= i_dec_valid && i_dec_ok && i_refine[decode_tag] != REFINE_NONE;
    end
  end

  // the frame values of block1 are held until the estimate leaves
  logic [$clog2(BLOCK_BUSY+1)-1:0] block_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_busy_r <= '0;
    end else if (i_dec_valid) begin
      block_busy_r <= $unsigned($clog2(BLOCK_BUSY + 1)'(BLOCK_BUSY));
    end else if (block_busy_r != '0) begin
      block_busy_r <= block_busy_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_valid) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int h = 0; h < 2; h++) begin
          logic signed [GROUP_W-1:0] sum_re;
          logic signed [GROUP_W-1:0] sum_im;
          sum_re = '0;
          sum_im = '0;
          for (int i = 0; i < GROUP_BITS; i++) begin
            logic [SLOT_W-1:0] j;
            j = $unsigned(SLOT_W'(g * GROUP_BITS + i));
            if ((j < split_bit(i_len[decode_tag])) == (h == 0)) begin
              if (i_dec_code[j]) begin
                sum_re = sum_re - GROUP_W'(store_re_r[decode_bank_r][j]);
                sum_im = sum_im - GROUP_W'(store_im_r[decode_bank_r][j]);
              end else begin
                sum_re = sum_re + GROUP_W'(store_re_r[decode_bank_r][j]);
                sum_im = sum_im + GROUP_W'(store_im_r[decode_bank_r][j]);
              end
            end
          end
          group1_re_r[g][h] <= sum_re;
          group1_im_r[g][h] <= sum_im;
        end
      end
      block1_whole_re_r <= i_whole_re[decode_tag];
      block1_whole_im_r <= i_whole_im[decode_tag];
      block1_coarse_r   <= i_coarse[decode_tag];
      block1_residual_r <= i_residual[decode_tag];
      block1_gear_r     <= i_gear[decode_tag];
      block1_rate_r     <= BLOCK_RECIP[i_len[decode_tag]];
    end
  end

  // A code bit sum is a quarter of its four symbols, so the header halves are
  // scaled by 4 to weigh every symbol as in the unique-word sum.
  logic                      block2_valid_r;
  logic signed [BLOCK_W-1:0] block2_re_r    [2];
  logic signed [BLOCK_W-1:0] block2_im_r    [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block2_valid_r <= 1'b0;
    end else begin
      block2_valid_r <= block1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      logic signed [BLOCK_W-1:0] sum_re;
      logic signed [BLOCK_W-1:0] sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int g = 0; g < GROUPS; g++) begin
        sum_re = sum_re + BLOCK_W'(group1_re_r[g][h]);
        sum_im = sum_im + BLOCK_W'(group1_im_r[g][h]);
      end
      block2_re_r[h] <= (h == 0 ? BLOCK_W'(block1_whole_re_r) : BLOCK_W'(0)) + (sum_re <<< 2);
      block2_im_r[h] <= (h == 0 ? BLOCK_W'(block1_whole_im_r) : BLOCK_W'(0)) + (sum_im <<< 2);
    end
  end

  // phase step between the halves, which are (L + 96) / 2 symbols apart
  logic                        block3_valid_r;
  logic signed [   MULT_W-1:0] block3_re_r       [2];
  logic signed [   MULT_W-1:0] block3_im_r       [2];
  logic                        block4_valid_r;
  logic signed [ 2*MULT_W-1:0] block4_rr_r;
  logic signed [ 2*MULT_W-1:0] block4_ii_r;
  logic signed [ 2*MULT_W-1:0] block4_ir_r;
  logic signed [ 2*MULT_W-1:0] block4_ri_r;
  logic                        block5_valid_r;
  logic signed [ATAN_IN_W-1:0] block5_re_r;
  logic signed [ATAN_IN_W-1:0] block5_im_r;
  logic                        block_angle_valid;
  logic signed [         15:0] block_angle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block3_valid_r <= 1'b0;
      block4_valid_r <= 1'b0;
      block5_valid_r <= 1'b0;
    end else begin
      block3_valid_r <= block2_valid_r;
      block4_valid_r <= block3_valid_r;
      block5_valid_r <= block4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [NORM_TOP_W-1:0] top;
    top = norm_top(
      NORM_IN_W'(block2_re_r[0]),
      NORM_IN_W'(block2_im_r[0]),
      NORM_IN_W'(block2_re_r[1]),
      NORM_IN_W'(block2_im_r[1])
    );
    for (int h = 0; h < 2; h++) begin
      block3_re_r[h] <= normalize(NORM_IN_W'(block2_re_r[h]), top);
      block3_im_r[h] <= normalize(NORM_IN_W'(block2_im_r[h]), top);
    end
  end

  always_ff @(posedge i_clk) begin
    block4_rr_r <= block3_re_r[1] * block3_re_r[0];
    block4_ii_r <= block3_im_r[1] * block3_im_r[0];
    block4_ir_r <= block3_im_r[1] * block3_re_r[0];
    block4_ri_r <= block3_re_r[1] * block3_im_r[0];
  end

  always_ff @(posedge i_clk) begin
    logic signed [2*MULT_W:0] cross_re;
    logic signed [2*MULT_W:0] cross_im;
    cross_re = (2 * MULT_W + 1)'(block4_rr_r) + (2 * MULT_W + 1)'(block4_ii_r);
    cross_im = (2 * MULT_W + 1)'(block4_ir_r) - (2 * MULT_W + 1)'(block4_ri_r);
    block5_re_r <= ATAN_IN_W'((cross_re + CROSS_HALF) >>> CROSS_SHIFT);
    block5_im_r <= ATAN_IN_W'((cross_im + CROSS_HALF) >>> CROSS_SHIFT);
  end

  rdm_demap_sync_atan #(
      .IN_W(ATAN_IN_W)
  ) u_block_atan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(block5_valid_r),
      .i_re   (block5_re_r),
      .i_im   (block5_im_r),
      .o_valid(block_angle_valid),
      .o_angle(block_angle)
  );

  // frame frequency over unique word and header, less the coarse value
  logic                     block_sum_valid_r;
  logic signed [   RES_W:0] block_sum_r;
  logic signed [      15:0] block_coarse_r;
  logic        [GEAR_W-1:0] block_gear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_sum_valid_r <= 1'b0;
    end else begin
      block_sum_valid_r <= block_angle_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [RES_W+10:0] scaled;
    scaled = (RES_W + 11)'(block_angle) * (RES_W + 11)'($signed({1'b0, block1_rate_r}));
    block_sum_r <= (RES_W + 1)'(block1_residual_r) + (RES_W + 1)'(scaled >>> 8);
    block_coarse_r <= block1_coarse_r;
    block_gear_r <= block1_gear_r;
  end

  always_comb begin
    logic signed [16:0] delta;
    delta   = 17'(block_sum_r >>> (4'(block_gear_r) + 4'd7));
    o_valid = block_sum_valid_r;
    o_omega = block_coarse_r + $signed(delta[16:1]) + $signed({15'd0, delta[0]});
  end


`ifndef SYNTHESIS
  a_decode_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> block_busy_r == '0);
  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_omega));
`endif

endmodule
