`timescale 1ns / 1ps

module rdm_ram_tb;

  localparam int SHAPES = 7;
  localparam int DEPTHS[SHAPES] = '{16, 40, 200, 256, 300, 512, 3000};
  localparam int WIDTHS[SHAPES] = '{64, 300, 32, 34, 100, 256, 20};

  // The simulation model scrambles the read data after its cycle, and so do the
  // macro models, while arrays of up to 4,096 bits stay in flops that hold it.
`ifdef RDM_ASAP7
  localparam bit ASAP7 = 1'b1;
`else
  localparam bit ASAP7 = 1'b0;
`endif

  logic              clk = 1'b0;
  logic [SHAPES-1:0] done;
  int                errors     [SHAPES];
  int                cycles = 0;

  always #5 clk = !clk;

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    rdm_ram_check #(
        .DEPTH    (DEPTHS[s]),
        .WIDTH    (WIDTHS[s]),
        .SCRAMBLED(!ASAP7 || DEPTHS[s] * WIDTHS[s] > 4096)
    ) u_check (
        .i_clk   (clk),
        .o_done  (done[s]),
        .o_errors(errors[s])
    );
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) $fatal(1, "watchdog: no result after %0d clocks", cycles);
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[s]) total += errors[s];
    if (total != 0) $fatal(1, "TEST FAILED: %0d read mismatches", total);
    $display("TEST PASSED");
    $finish;
  end

endmodule
