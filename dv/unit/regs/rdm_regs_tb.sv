`timescale 1ns / 1ps

module rdm_regs_tb;

  localparam int WATCHDOG_CLOCKS = 400000;

  logic clk = 1'b0;
  logic gw_start;
  logic gw_done;
  int   gw_errors;
  logic tm_start;
  logic tm_done;
  int   tm_errors;
  int   cycles;

  always #5 clk = !clk;

  rdm_regs_bench #(
      .GATEWAY(1'b1)
  ) u_gateway (
      .i_clk   (clk),
      .i_start (gw_start),
      .o_done  (gw_done),
      .o_errors(gw_errors)
  );

  rdm_regs_bench #(
      .GATEWAY(1'b0)
  ) u_telemetry (
      .i_clk   (clk),
      .i_start (tm_start),
      .o_done  (tm_done),
      .o_errors(tm_errors)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CLOCKS) $fatal(1, "watchdog: no result after %0d clocks", cycles);
  end

  initial begin
    string build;
    cycles   = 0;
    gw_start = 1'b0;
    tm_start = 1'b0;
    if (!$value$plusargs("build=%s", build)) build = "both";
    if (build == "gateway" || build == "both") begin
      gw_start = 1'b1;
      wait (gw_done);
    end
    if (build == "telemetry" || build == "both") begin
      tm_start = 1'b1;
      wait (tm_done);
    end
    if (gw_errors != 0 || tm_errors != 0) begin
      $fatal(1, "TEST FAILED: %0d gateway and %0d telemetry errors", gw_errors, tm_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
