`timescale 1ns / 1ps
module tb_ictl;

  logic   clk;
  logic   rst_n;
  logic   done_gw;
  logic   done_tm;
  longint cycles;
  longint max_cycles;

  ictl_env #(
      .LANES(16),
      .SEED (11)
  ) u_gateway (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (done_gw)
  );

  ictl_env #(
      .LANES(4),
      .SEED (23)
  ) u_telemetry (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (done_tm)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100000;
    rst_n  = 1'b0;
    cycles = 0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    wait (done_gw && done_tm);
    @(negedge clk);
    u_gateway.report();
    u_telemetry.report();
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

endmodule
