module tb_decim;

  localparam int WATCHDOG_CYCLES = 2000000;

  logic clk;
  int   cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_decim_unit #(.LANES(rdm_pkg::GW_LANES)) u_gateway (.i_clk(clk));

  tb_decim_unit #(.LANES(rdm_pkg::TM_LANES)) u_telemetry (.i_clk(clk));

  // watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test still running after %0d cycles", cycles);
  end

  initial begin
    string name;
    cycles = 0;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test= given");
    fork
      u_gateway.run(name);
      u_telemetry.run(name);
    join
    if (u_gateway.errors != 0 || u_telemetry.errors != 0) begin
      $fatal(1, "%s: %0d mismatches at L=16, %0d at L=4", name, u_gateway.errors,
             u_telemetry.errors);
    end
    $display("%s: %0d checks noted at L=16, %0d at L=4", name, u_gateway.notes, u_telemetry.notes);
    $display("TEST PASSED");
    $finish;
  end

endmodule
