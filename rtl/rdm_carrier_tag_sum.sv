module rdm_carrier_tag_sum
  import rdm_pkg::*;
  import rdm_carrier_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_end,
    input  logic                        i_restart,
    input  ref_meta_t                   i_meta,
    input  logic signed [      Z_W-1:0] i_close_re     [WORD_SYMS],
    input  logic signed [      Z_W-1:0] i_close_im     [WORD_SYMS],
    input  logic signed [      Z_W-1:0] i_open_re      [WORD_SYMS],
    input  logic signed [      Z_W-1:0] i_open_im      [WORD_SYMS],
    input  logic signed [BLOCK_LEN_W:0] i_center_offset,
    input  logic        [APPLIED_W-1:0] i_freq,
    input  logic        [APPLIED_W-1:0] i_applied,
    output logic                        o_ref_valid,
    output logic signed [    SUM_W-1:0] o_ref_re,
    output logic signed [    SUM_W-1:0] o_ref_im,
    output ref_meta_t                   o_ref_meta
);

  localparam int TREE_W = Z_W + WORD_IDX_W;
  localparam int CENTER_W = BLOCK_LEN_W + 1;

  // distances to the previous reference and the previous unique word
  logic [POS_W-1:0] last_center_r;
  logic [POS_W-1:0] last_uw_center_r;

  always_ff @(posedge i_clk) begin
    if (i_end) begin
      last_center_r <= i_meta.center;
      if (i_meta.uw) begin
        last_uw_center_r <= i_meta.center;
      end
    end
  end

  // applied phase of the references
  logic        [APPLIED_W-1:0] last_freq_r;
  logic        [APPLIED_W-1:0] t0_applied_r;
  logic        [APPLIED_W-1:0] t0_freq_r;
  logic signed [ CENTER_W-1:0] t0_center_offset_r;
  logic signed [APPLIED_W-1:0] center_prod_r;
  logic        [APPLIED_W-1:0] t1_applied_r;
  logic        [         15:0] advance_high_r;
  logic        [APPLIED_W-1:0] advance_low_r;

  // block sums
  logic signed [   TREE_W-1:0] t3_close_re_r      [4];
  logic signed [   TREE_W-1:0] t3_close_im_r      [4];
  logic signed [   TREE_W-1:0] t3_open_re_r       [4];
  logic signed [   TREE_W-1:0] t3_open_im_r       [4];
  logic signed [   TREE_W-1:0] t4_close_re_r      [2];
  logic signed [   TREE_W-1:0] t4_close_im_r      [2];
  logic signed [   TREE_W-1:0] t4_open_re_r       [2];
  logic signed [   TREE_W-1:0] t4_open_im_r       [2];
  logic signed [   TREE_W-1:0] t5_close_re_r;
  logic signed [   TREE_W-1:0] t5_close_im_r;
  logic signed [   TREE_W-1:0] t5_open_re_r;
  logic signed [   TREE_W-1:0] t5_open_im_r;
  logic        [          2:0] tree_valid_r;
  logic        [          2:0] tree_end_r;
  logic        [          2:0] tree_restart_r;
  ref_meta_t                   tree_meta_r        [3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_valid_r <= '0;
      tree_end_r   <= '0;
    end else begin
      tree_valid_r <= {tree_valid_r[1:0], i_valid};
      tree_end_r   <= {tree_end_r[1:0], i_end};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 4; p++) begin
      t3_close_re_r[p] <= TREE_W'(i_close_re[2*p]) + TREE_W'(i_close_re[2*p+1]);
      t3_close_im_r[p] <= TREE_W'(i_close_im[2*p]) + TREE_W'(i_close_im[2*p+1]);
      t3_open_re_r[p]  <= TREE_W'(i_open_re[2*p]) + TREE_W'(i_open_re[2*p+1]);
      t3_open_im_r[p]  <= TREE_W'(i_open_im[2*p]) + TREE_W'(i_open_im[2*p+1]);
    end
    for (int p = 0; p < 2; p++) begin
      t4_close_re_r[p] <= t3_close_re_r[2*p] + t3_close_re_r[2*p+1];
      t4_close_im_r[p] <= t3_close_im_r[2*p] + t3_close_im_r[2*p+1];
      t4_open_re_r[p]  <= t3_open_re_r[2*p] + t3_open_re_r[2*p+1];
      t4_open_im_r[p]  <= t3_open_im_r[2*p] + t3_open_im_r[2*p+1];
    end
    t5_close_re_r               <= t4_close_re_r[0] + t4_close_re_r[1];
    t5_close_im_r               <= t4_close_im_r[0] + t4_close_im_r[1];
    t5_open_re_r                <= t4_open_re_r[0] + t4_open_re_r[1];
    t5_open_im_r                <= t4_open_im_r[0] + t4_open_im_r[1];
    tree_restart_r              <= {tree_restart_r[1:0], i_restart};
    tree_meta_r[0]              <= i_meta;
    tree_meta_r[0].distance     <= i_meta.center - last_center_r;
    tree_meta_r[0].uw_distance  <= i_meta.center - last_uw_center_r;
    tree_meta_r[1]              <= tree_meta_r[0];
    tree_meta_r[2]              <= tree_meta_r[1];
    tree_meta_r[0].base_freq    <= last_freq_r;
    tree_meta_r[2].applied      <= t1_applied_r + unsigned'(center_prod_r);
    tree_meta_r[2].base_advance <= {advance_high_r, 16'd0} + advance_low_r;
  end

  // applied phase at the block centre and advance of the base frequency over the distance

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_freq_r <= '0;
    end else if (i_end) begin
      last_freq_r <= i_freq;
    end
  end

  always_ff @(posedge i_clk) begin
    t0_applied_r <= i_applied;
    t0_freq_r <= i_freq;
    t0_center_offset_r <= i_center_offset;
    center_prod_r <= signed'(t0_freq_r) * APPLIED_W'(t0_center_offset_r);
    advance_high_r <= tree_meta_r[0].base_freq[31:16] * tree_meta_r[0].distance;
    advance_low_r      <= APPLIED_W'(tree_meta_r[0].base_freq[15:0]) * APPLIED_W'(tree_meta_r[0].distance);
    t1_applied_r <= t0_applied_r;
  end

  // block accumulator
  logic signed [SUM_W-1:0] acc_re_r;
  logic signed [SUM_W-1:0] acc_im_r;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  assign sum_re = acc_re_r + SUM_W'(t5_close_re_r);
  assign sum_im = acc_im_r + SUM_W'(t5_close_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_re_r    <= '0;
      acc_im_r    <= '0;
      o_ref_valid <= 1'b0;
    end else begin
      o_ref_valid <= tree_end_r[2];
      if (tree_valid_r[2]) begin
        if (tree_restart_r[2]) begin
          acc_re_r <= SUM_W'(t5_open_re_r);
          acc_im_r <= SUM_W'(t5_open_im_r);
        end else begin
          acc_re_r <= acc_re_r + SUM_W'(t5_open_re_r);
          acc_im_r <= acc_im_r + SUM_W'(t5_open_im_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_ref_re   <= sum_re;
    o_ref_im   <= sum_im;
    o_ref_meta <= tree_meta_r[2];
  end

endmodule
