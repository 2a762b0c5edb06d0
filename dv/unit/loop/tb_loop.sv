`timescale 1ns / 1ps
module tb_loop;

  logic clk;
  logic rst_gw_n;
  logic rst_tm_n;
  longint cycles;
  longint run_cycles;
  int lanes;

  loop_pair #(
      .LANES(16)
  ) u_gateway (
      .clk  (clk),
      .rst_n(rst_gw_n)
  );

  loop_pair #(
      .LANES(4)
  ) u_telemetry (
      .clk  (clk),
      .rst_n(rst_tm_n)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    cycles   = 0;
    rst_gw_n = 1'b0;
    rst_tm_n = 1'b0;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("lanes=%d", lanes)) lanes = 16;
    if (lanes == 16) u_gateway.configure();
    else u_telemetry.configure();
    repeat (6) @(negedge clk);
    if (lanes == 16) rst_gw_n = 1'b1;
    else rst_tm_n = 1'b1;
    repeat (run_cycles) @(negedge clk);
    if (lanes == 16) u_gateway.analyse();
    else u_telemetry.analyse();
    if (u_gateway.failed || u_telemetry.failed) $fatal(1, "loop: checks failed");
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > run_cycles + 1000) $fatal(1, "watchdog: %0d cycles", cycles);
  end

endmodule
