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

  // Nothing is sampled before the first reset. The clock can fall at time 0, before any
  // rising edge, and the registers below would then give their random initial values.
  bit reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  // The values of each clock are registered and sampled at the falling edge, because
  // a covergroup sampled at the rising edge races the registers it reads.
  logic  arm_r;
  logic  at_frame_r;
  logic  done_r;
  mode_e filled_r;

  always_ff @(posedge i_clk) begin
    arm_r      <= i_rst_n && i_arm;
    at_frame_r <= i_at_frame;
    done_r     <= i_rst_n && i_done;
    filled_r   <= mode_r;
  end

  // a mode counts as covered when a capture armed in it has filled
  covergroup cg_capture @(negedge i_clk);
    option.per_instance = 0;
    cp_armed: coverpoint at_frame_r iff (arm_r && reset_seen) {
      bins now = {1'b0};
      bins at_frame = {1'b1};
    }
    cp_filled: coverpoint filled_r iff (done_r && reset_seen) {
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
