module tb_compact;
  import rdm_pkg::*;

  logic clk;
  int   lanes;
  int   watchdog;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("lanes=%d", lanes)) lanes = GW_LANES;
    if (lanes != GW_LANES && lanes != TM_LANES) $fatal(1, "unsupported +lanes=%0d", lanes);
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 200000;
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", watchdog);
  end

  tb_compact_core #(
      .LANES   (GW_LANES),
      .WORD_PTS(GW_WORD_PTS)
  ) u_gateway (
      .i_clk   (clk),
      .i_enable(lanes == GW_LANES)
  );

  tb_compact_core #(
      .LANES   (TM_LANES),
      .WORD_PTS(TM_WORD_PTS)
  ) u_telemetry (
      .i_clk   (clk),
      .i_enable(lanes == TM_LANES)
  );

endmodule
