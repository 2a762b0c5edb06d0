module tb_ictl_formal;
  import rdm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int cycles = 200000;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // both lane counts side by side, each with its own stimulus
  for (genvar g = 0; g < 2; g++) begin : g_lanes
    localparam int LANES = (g == 0) ? TM_LANES : GW_LANES;

    ictl_cfg_t                     cfg;
    logic                          valid;
    dropout_t                      dropout;
    logic signed [ CORR_W-1:0]     corr;
    logic                          switch_req;
    logic        [ STEP_W-1:0]     switch_step;
    logic        [       31:0]     switch_strobe;
    int                            placements = 0;
    int                            switches = 0;
    int                            dropout_left = 0;
    logic        [       31:0]     placed_cnt;
    logic                          applied;

    assign placed_cnt = u_props.strobe_cnt;
    assign applied    = u_props.switch_done;

    rdm_ictl_formal #(
        .LANES(LANES)
    ) u_props (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_cfg          (cfg),
        .i_valid        (valid),
        .i_dropout      (dropout),
        .i_corr         (corr),
        .i_switch       (switch_req),
        .i_switch_step  (switch_step),
        .i_switch_strobe(switch_strobe)
    );

    // steps across the whole range and beyond it, so that both clamps are taken
    function automatic logic [STEP_W-1:0] random_step();
      case (pick(0, 9))
        0: return 34'h1_0000_0000;
        1: return 34'h2_8000_0000;
        2: return 34'h2_0000_0000;
        3: return STEP_W'({$urandom, $urandom});
        default: return 34'h1_0000_0000 + STEP_W'({$urandom, $urandom}) % 34'h1_8000_0001;
      endcase
    endfunction

    task automatic drive();
      if (pick(0, 999) == 0) cfg.step = random_step();
      case (pick(0, 9))
        0: corr = CORR_W'($signed({$urandom, $urandom}));
        1, 2: corr = '0;
        default: corr = CORR_W'($signed(pick(-(1 << 28), 1 << 28)));
      endcase
      valid = pick(0, 9) != 0;
      dropout.start = 1'b0;
      if (dropout_left > 0) begin
        dropout_left--;
        dropout.active = dropout_left > 0;
      end else if (pick(0, 4999) == 0) begin
        dropout_left   = pick(2, 30);
        dropout.start  = 1'b1;
        dropout.active = 1'b1;
      end else begin
        dropout.active = 1'b0;
      end
      if (dropout.active) valid = 1'b0;

      // a switch is requested a few vectors ahead and held until it is applied
      if (!switch_req && pick(0, 199) == 0) begin
        switch_req    = 1'b1;
        switch_step   = random_step();
        switch_strobe = placed_cnt + 32'(pick(-LANES, 6 * LANES));
      end else if (switch_req && (applied || pick(0, 999) == 0)) begin
        switch_req = 1'b0;
      end
    endtask

    always @(posedge clk) begin
      if (rst_n && u_props.place_valid && u_props.count != 0) placements++;
      if (rst_n && u_props.switch_done) switches++;
    end

    initial begin
      cfg = '0;
      cfg.step = 34'h1_3333_3333;
      valid = 1'b0;
      dropout = '0;
      corr = '0;
      switch_req = 1'b0;
      switch_step = cfg.step;
      switch_strobe = '0;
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
      if (!rst_n) repeat (3) @(negedge clk);
    end
    $display("placements %0d and %0d, switches %0d and %0d", g_lanes[0].placements,
             g_lanes[1].placements, g_lanes[0].switches, g_lanes[1].switches);
    if (g_lanes[0].switches == 0 || g_lanes[1].switches == 0) $fatal(1, "no switch applied");
    $display("TEST PASSED");
    $finish;
  end

endmodule
