// The original and the mutated estimator on the same inputs. The proof exposes internal
// registers as ports, and the block terms into the run sums are free inputs, the same for both
// copies. Two checks are built from this file.
// With RUN, reset is applied in the first clock and the outputs are compared from the second.
// o_bad flags a different valid or saturation flag, or different run sums when a run is done,
// together with the helper invariants that make the check inductive.
// Otherwise the run sums of both copies are free inputs as well, equal in the first clock only,
// and o_bad flags, 17 clocks later, a valid estimate that no run done 17 clocks earlier asked for,
// or estimates that differ. Any state is a start state, so the estimate is shown to depend on the
// run sums of the run done 17 clocks earlier and on nothing else that differs.
module rdm_fll_est_miter (
    input          i_clk,
    input          i_rst_n,
    input          i_abort,
    input          i_valid,
    input  [143:0] i_z_re,
    input  [143:0] i_z_im,
    input  [  7:0] i_known,
    input          i_sof_any,
    input          i_sof_in_step,
    input  [  2:0] i_sof_at,
    input  [ 28:0] i_term_re,
    input  [ 28:0] i_term_im,
    input  [ 31:0] i_acc_re,
    input  [ 31:0] i_acc_im,
    input  [ 31:0] i_other_re,
    input  [ 31:0] i_other_im,
    output         o_bad
);

  reg  started_r = 1'b0;

  always @(posedge i_clk) started_r <= 1'b1;

`ifdef RUN
  wire rst_n = i_rst_n & started_r;
`else
  wire rst_n = i_rst_n;
`endif

  wire gold_valid, gate_valid, gold_sat, gate_sat, gold_done, gate_done;
  wire [19:0] gold_est, gate_est;
  wire [31:0] gold_acc_re, gate_acc_re, gold_acc_im, gate_acc_im;
  wire gold_p1, gate_p1, gold_p2, gate_p2, run_open;
  wire [4:0] blocks;
  wire [7:0] block, first, last;

  gold u_gold (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_abort      (i_abort),
      .i_valid      (i_valid),
      .i_z_re       (i_z_re),
      .i_z_im       (i_z_im),
      .i_known      (i_known),
      .i_sof_any    (i_sof_any),
      .i_sof_in_step(i_sof_in_step),
      .i_sof_at     (i_sof_at),
      .o_valid      (gold_valid),
      .o_est        (gold_est),
      .o_sat        (gold_sat),
      .run_done     (gold_done),
      .acc_re_r     (gold_acc_re),
      .acc_im_r     (gold_acc_im),
      .p2_re_r      (i_term_re),
      .p2_im_r      (i_term_im),
      .run_open_r   (run_open),
      .blocks_r     (blocks),
      .e1_block_r   (block[0]),
      .e1_first_r   (first[0]),
      .e1_end_r     (last[0]),
      .tree_block_r (block[3:1]),
      .tree_first_r (first[3:1]),
      .tree_end_r   (last[3:1]),
      .w1_block_r   (block[4]),
      .w1_first_r   (first[4]),
      .w1_end_r     (last[4]),
      .w2_block_r   (block[5]),
      .w2_first_r   (first[5]),
      .w2_end_r     (last[5]),
      .p1_block_r   (gold_p1),
      .p1_first_r   (first[6]),
      .p1_end_r     (last[6]),
      .p2_block_r   (gold_p2),
      .p2_first_r   (first[7]),
      .p2_end_r     (last[7])
  );

  assign block[6] = gold_p1;
  assign block[7] = gold_p2;

  gate u_gate (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_abort      (i_abort),
      .i_valid      (i_valid),
      .i_z_re       (i_z_re),
      .i_z_im       (i_z_im),
      .i_known      (i_known),
      .i_sof_any    (i_sof_any),
      .i_sof_in_step(i_sof_in_step),
      .i_sof_at     (i_sof_at),
      .o_valid      (gate_valid),
      .o_est        (gate_est),
      .o_sat        (gate_sat),
      .run_done     (gate_done),
      .acc_re_r     (gate_acc_re),
      .acc_im_r     (gate_acc_im),
      .p2_re_r      (i_term_re),
      .p2_im_r      (i_term_im),
      .p1_block_r   (gate_p1),
      .p2_block_r   (gate_p2)
  );

  wire run_bad = gold_done != gate_done
      || (gold_done && (gold_acc_re != gate_acc_re || gold_acc_im != gate_acc_im));
  wire flag_bad = gold_valid != gate_valid || gold_sat != gate_sat;
  wire est_bad = gold_valid && gold_est != gate_est;

`ifdef RUN
  // a block of the original has reached the run sum since the last reset
  reg seen_r = 1'b0;

  always @(posedge i_clk) seen_r <= rst_n && (seen_r || gold_p2);

  // stages from the block alignment (0) to the last product stage (7); ahead[i] is a first
  // block in a stage after i
  wire [7:0] first_block = block & first;
  wire [7:0] ahead;

  genvar i;
  generate
    for (i = 0; i < 8; i = i + 1) begin : g_ahead
      assign ahead[i] = |(first_block >> (i + 1));
    end
  endgenerate

  wire acc_same = gold_acc_re == gate_acc_re && gold_acc_im == gate_acc_im;
  wire acc_zero = gold_acc_re == 0 && gold_acc_im == 0 && gate_acc_re == 0 && gate_acc_im == 0;
  wire idle = block == 0 && last == 0;

  // once a block has reached the run sum, both copies hold the same sum and flags; before
  // that, every later block, every run end and an open run that has counted blocks follow a
  // first block still in the pipeline, and the mutated flags differ only right after reset
  wire helper_bad = (seen_r && !(acc_same && gold_p1 == gate_p1 && gold_p2 == gate_p2))
      || (!seen_r && ((block & ~first & ~ahead) != 0 || (last & ~ahead) != 0
                      || (run_open && blocks != 0 && first_block == 0)
                      || !(gold_acc_re == 0 && gold_acc_im == 0)))
      || (gold_p1 != gate_p1 && !(!seen_r && idle && acc_zero && !gold_p1 && gold_p2 == gate_p2))
      || (gold_p2 != gate_p2 && !(!seen_r && idle && acc_zero && !gold_p2));

  assign o_bad = started_r && (run_bad || flag_bad || helper_bad);
`else
  // the clock count from the start state, and whether a run was done in the first clock
  reg [4:0] clock_r = 5'd0;
  reg       done_r = 1'b0;

  always @(posedge i_clk) begin
    if (clock_r != 5'd31) clock_r <= clock_r + 5'd1;
    if (clock_r == 5'd0) done_r <= gold_done;
  end

  assign gold_acc_re = i_acc_re;
  assign gold_acc_im = i_acc_im;
  assign gate_acc_re = clock_r == 5'd0 ? i_acc_re : i_other_re;
  assign gate_acc_im = clock_r == 5'd0 ? i_acc_im : i_other_im;

  assign o_bad = clock_r == 5'd17 && ((gold_valid && !done_r) || gold_valid != gate_valid || est_bad);
`endif

endmodule
