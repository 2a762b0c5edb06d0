`timescale 1ps / 1ps

// gate-level reset check of the routed rdm_commit, every register starting at X
module rdm_gls_commit_tb;
  import rdm_pkg::*;

  localparam int LANES = GW_LANES;
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int LEN_W = 14;
  localparam int PERIOD = 2778;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 64;

  logic                       clk;
  logic                       rst_n;
  logic          [STEP_W-1:0] switch_step;
  logic          [      31:0] switch_strobe;
  logic                       ictl_switch;
  logic                       decim_flush;
  logic                       rescale;
  logic          [       3:0] rescale_shift;
  logic                       ted_hold;
  logic                       sync_cut;
  logic                       arm_hold;
  commit_apply_t              apply;
  commit_stat_t               stat;

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // inputs idle and known from the start
  rdm_commit u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req           (1'b0),
      .i_sync_lock     (1'b0),
      .i_dropout       ('0),
      .i_step          ('0),
      .i_step_active   ('0),
      .i_decim         ('0),
      .i_decim_active  ('0),
      .i_bank          (1'b0),
      .i_next_sym_valid(1'b0),
      .i_next_sym      ('0),
      .i_frame_len     (LEN_W'(0)),
      .i_arm           (1'b0),
      .i_arm_sym       ('0),
      .i_out_valid     (1'b0),
      .i_out_sym       ('0),
      .i_out_flush     ('0),
      .i_place_valid   (1'b0),
      .i_strobe_cnt    ('0),
      .i_count         (COUNT_W'(0)),
      .i_parity        (1'b0),
      .i_switch_done   (1'b0),
      .o_apply         (apply),
      .o_ictl_switch   (ictl_switch),
      .o_switch_step   (switch_step),
      .o_switch_strobe (switch_strobe),
      .o_decim_flush   (decim_flush),
      .o_rescale       (rescale),
      .o_rescale_shift (rescale_shift),
      .o_ted_hold      (ted_hold),
      .o_sync_cut      (sync_cut),
      .o_arm_hold      (arm_hold),
      .o_stat          (stat)
  );

  // every output known from the first edge after reset on
  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #(PERIOD / 4);
      if ($isunknown(
              {
                apply,
                ictl_switch,
                switch_step,
                switch_strobe,
                decim_flush,
                rescale,
                rescale_shift,
                ted_hold,
                sync_cut,
                arm_hold,
                stat
              }
          )) begin
        $display("TEST FAILED: unknown output after reset at %0t", $time);
        $fatal(1);
      end
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
