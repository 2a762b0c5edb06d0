module rdm_cov_capture (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_arm,
    input logic i_at_frame,
    input logic i_done
);

  typedef enum int {
    MODE_NOW   = 0,
    MODE_FRAME = 1
  } mode_e;

  mode_e mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_NOW;
    end else if (i_arm) begin
      mode_r <= i_at_frame ? MODE_FRAME : MODE_NOW;
    end
  end

  // a mode counts as covered when a capture armed in it has filled
  covergroup cg_capture @(posedge i_clk);
    option.per_instance = 0;
    cp_armed: coverpoint i_at_frame iff (i_rst_n && i_arm) {
      bins now = {1'b0};
      bins at_frame = {1'b1};
    }
    cp_filled: coverpoint mode_r iff (i_rst_n && i_done) {
      bins now = {MODE_NOW};
      bins at_frame = {MODE_FRAME};
    }
  endgroup

  cg_capture capture_cov = new;

endmodule

bind rdm_regs_capture rdm_cov_capture u_cov_capture (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_arm     (i_arm),
    .i_at_frame(i_at_frame),
    .i_done    (o_done)
);
