`timescale 1ns / 1ps

module rdm_ram_model_tb;

  localparam int SHAPES = 7;
  localparam int DEPTHS[SHAPES] = '{16, 40, 200, 256, 300, 512, 3000};
  localparam int WIDTHS[SHAPES] = '{64, 300, 32, 34, 100, 256, 20};

  // the pattern is checked where the first chunk holds the whole state
  localparam int PATTERN_SHAPES = 5;
  localparam int PATTERN_DEPTHS[PATTERN_SHAPES] = '{16, 40, 200, 256, 300};
  localparam int PATTERN_WIDTHS[PATTERN_SHAPES] = '{64, 300, 32, 34, 100};

  logic                      clk = 1'b0;
  logic [        SHAPES-1:0] done;
  logic [PATTERN_SHAPES-1:0] pattern_done;
  int                        errors        [        SHAPES];
  int                        pattern_errors[PATTERN_SHAPES];
  int                        cycles = 0;

  always #5 clk = !clk;

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    rdm_ram_check #(
        .DEPTH    (DEPTHS[s]),
        .WIDTH    (WIDTHS[s]),
        .SCRAMBLED(1'b1)
    ) u_check (
        .i_clk   (clk),
        .o_done  (done[s]),
        .o_errors(errors[s])
    );
  end

  for (genvar s = 0; s < PATTERN_SHAPES; s++) begin : g_pattern
    rdm_ram_scramble_check #(
        .DEPTH(PATTERN_DEPTHS[s]),
        .WIDTH(PATTERN_WIDTHS[s])
    ) u_check (
        .i_clk   (clk),
        .o_done  (pattern_done[s]),
        .o_errors(pattern_errors[s])
    );
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) $fatal(1, "watchdog: no result after %0d clocks", cycles);
  end

  initial begin
    int total;
    wait (&done && &pattern_done);
    total = 0;
    foreach (errors[s]) total += errors[s];
    foreach (pattern_errors[s]) total += pattern_errors[s];
    if (total != 0) $fatal(1, "TEST FAILED: %0d read mismatches", total);
    $display("TEST PASSED");
    $finish;
  end

endmodule
