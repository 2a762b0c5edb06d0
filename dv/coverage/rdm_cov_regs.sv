module rdm_cov_regs
  import rdm_pkg::*;
  import rdm_regs_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_sample,
    input logic                i_pwrite,
    input logic                i_misaligned,
    input logic                i_hit_any,
    input logic                i_hit_read_only,
    input logic                i_len_bad,
    input logic                i_mode_bad,
    input logic                i_decim_bad,
    input logic                i_commit_bad,
    input logic                i_hit_len,
    input logic                i_hit_mode,
    input logic                i_hit_decim,
    input logic                i_hit_ctrl,
    input logic                i_hit_cap_data,
    input logic                i_cap_available,
    input logic [IRQ_BITS-1:0] i_irq_status
);

  typedef enum int {
    ERR_MISALIGNED  = 0,
    ERR_UNMAPPED    = 1,
    ERR_READ_ONLY   = 2,
    ERR_FRAME_LEN   = 3,
    ERR_APSK        = 4,
    ERR_DECIM       = 5,
    ERR_STEP        = 6,
    ERR_CAPTURE     = 7
  } error_e;

  covergroup cg_error with function sample (error_e cause);
    option.per_instance = 0;
    cp_cause: coverpoint cause {
      bins misaligned = {ERR_MISALIGNED};
      bins unmapped = {ERR_UNMAPPED};
      bins read_only_write = {ERR_READ_ONLY};
      bins frame_length = {ERR_FRAME_LEN};
      bins apsk_mode = {ERR_APSK};
      bins decimation = {ERR_DECIM};
      bins commit_step = {ERR_STEP};
      bins capture_unavailable = {ERR_CAPTURE};
    }
  endgroup

  // the bit numbers follow the IRQ_STATUS table
  covergroup cg_irq with function sample (int unsigned source);
    option.per_instance = 0;
    cp_source: coverpoint source {
      bins timing_lock = {0};
      bins timing_loss = {1};
      bins frame_lock = {2};
      bins frame_loss = {3};
      bins hdr_fail = {4};
      bins hdr_mismatch = {5};
      bins timing_slip = {6};
      bins slip_drop = {7};
      bins obuf_drop = {8};
      bins obuf_abort = {9};
      bins soft_drop = {10};
      bins soft_abort = {11};
      bins saturation = {I_SATURATION};
      bins commit_done = {I_COMMIT_DONE};
      bins mer_done = {14};
      bins uw_miss = {15};
      bins cycle_slip = {I_CYCLE_SLIP};
      bins dropout = {I_DROPOUT};
      bins frame_drop = {I_FRAME_DROP};
      bins capture_done = {I_CAPTURE_DONE};
    }
  endgroup

  cg_error error_cov = new;
  cg_irq   irq_cov = new;

  // Nothing is sampled before the first reset. The clock can fall at time 0, before any
  // rising edge, and the registers below would then give their random initial values.
  bit reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  // The values of each clock are registered and sampled at the falling edge, because
  // a covergroup sampled at the rising edge races the registers it reads.
  logic [IRQ_BITS-1:0] irq_r;
  logic [IRQ_BITS-1:0] rise_r;
  logic [         7:0] cause_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r   <= '0;
      rise_r  <= '0;
      cause_r <= '0;
    end else begin
      irq_r  <= i_irq_status;
      rise_r <= i_irq_status & ~irq_r;
      cause_r <= '0;
      if (i_sample) begin
        cause_r[ERR_MISALIGNED] <= i_misaligned;
        cause_r[ERR_UNMAPPED]   <= !i_hit_any;
        cause_r[ERR_READ_ONLY]  <= i_pwrite && i_hit_read_only;
        cause_r[ERR_FRAME_LEN]  <= i_pwrite && i_hit_len && i_len_bad;
        cause_r[ERR_APSK]       <= i_pwrite && i_hit_mode && i_mode_bad;
        cause_r[ERR_DECIM]      <= i_pwrite && i_hit_decim && i_decim_bad;
        cause_r[ERR_STEP]       <= i_pwrite && i_hit_ctrl && i_commit_bad;
        cause_r[ERR_CAPTURE]    <= !i_pwrite && i_hit_cap_data && !i_cap_available;
      end
    end
  end

  // every cause of an error response, several may meet in one access
  always @(negedge i_clk) begin
    for (int b = 0; b < IRQ_BITS; b++) begin
      if (rise_r[b] && reset_seen) irq_cov.sample(b);
    end
    for (int c = 0; c < 8; c++) begin
      if (cause_r[c] && reset_seen) error_cov.sample(error_e'(c));
    end
  end

endmodule

bind rdm_regs rdm_cov_regs u_cov_regs (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_sample       (sample),
    .i_pwrite       (i_pwrite),
    .i_misaligned   (misaligned),
    .i_hit_any      (hit_any),
    .i_hit_read_only(hit_read_only),
    .i_len_bad      (len_bad),
    .i_mode_bad     (mode_bad),
    .i_decim_bad    (decim_bad),
    .i_commit_bad   (commit_bad),
    .i_hit_len      (hit_cfg[R_FRAME_LEN]),
    .i_hit_mode     (hit_cfg[R_FRAME_MODE]),
    .i_hit_decim    (hit_cfg[R_DECIM]),
    .i_hit_ctrl     (hit_ctrl),
    .i_hit_cap_data (hit_cap_data),
    .i_cap_available(cap_available),
    .i_irq_status   (irq_status)
);
