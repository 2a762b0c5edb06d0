module tb_ted_formal;
  import rdm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int cycles = 200000;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  for (genvar g = 0; g < 2; g++) begin : g_lanes
    localparam int LANES = (g == 0) ? TM_LANES : GW_LANES;
    localparam int BASE_W = $clog2(LANES);
    localparam int COUNT_W = $clog2(LANES + 1);

    ted_cfg_t                            cfg;
    logic                                hold;
    dropout_t                            dropout;
    logic                                valid;
    logic        [       COUNT_W-1:0]    count;
    logic                                parity;
    sym_t        [         LANES-1:0]    pts;
    logic signed [CORR_W+BASE_W+5:0]     wsum;
    int                                  saturations = 0;
    logic                                sat;

    rdm_ted_formal #(
        .LANES(LANES)
    ) u_props (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_cfg    (cfg),
        .i_hold   (hold),
        .i_dropout(dropout),
        .i_valid  (valid),
        .i_count  (count),
        .i_parity (parity),
        .i_pts    (pts),
        .i_wsum   (wsum)
    );

    assign sat = u_props.evt.int_sat;

    // large gains and full-scale symbols drive the integrator and the correction into their limits
    task automatic drive();
      if (pick(0, 1999) == 0) begin
        cfg.kp_mant = 16'($urandom);
        cfg.kp_exp  = 6'(pick(0, 40));
        cfg.ki_mant = 16'($urandom);
        cfg.ki_exp  = 6'(pick(0, 40));
        cfg.comp_sd = {1'b0, 15'($urandom)};
      end
      cfg.hold  = pick(0, 199) == 0;
      cfg.clear = pick(0, 4999) == 0;
      hold      = pick(0, 99) == 0;
      dropout.start = pick(0, 2999) == 0;
      dropout.active = dropout.start || (dropout.active && pick(0, 19) != 0);
      valid  = pick(0, 3) != 0;
      count  = COUNT_W'(pick(0, LANES));
      parity = 1'($urandom);
      for (int j = 0; j < LANES; j++) pts[j] = sym_t'($urandom);
      wsum = (CORR_W + BASE_W + 6)'($signed({$urandom, $urandom})) >>> pick(0, 12);
    endtask

    always @(posedge clk) begin
      if (rst_n && sat) saturations++;
    end

    initial begin
      cfg = '0;
      cfg.kp_mant = 16'h8000;
      cfg.ki_mant = 16'h8000;
      hold = 1'b0;
      dropout = '0;
      valid = 1'b0;
      count = '0;
      parity = 1'b0;
      pts = '0;
      wsum = '0;
      forever begin
        @(negedge clk);
        drive();
      end
    end
  end

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      rst_n = pick(0, 19999) != 0;
    end
    $display("saturations %0d and %0d", g_lanes[0].saturations, g_lanes[1].saturations);
    if (g_lanes[0].saturations == 0 || g_lanes[1].saturations == 0) $fatal(1, "no saturation");
    $display("TEST PASSED");
    $finish;
  end

endmodule
