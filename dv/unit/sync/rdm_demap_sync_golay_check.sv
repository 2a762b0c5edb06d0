module rdm_demap_sync_golay_check;

  import rdm_pkg::*;

  localparam int CODE_W = 2 * HDR_BITS;
  localparam int LATENCY = 4;

  logic                clk;
  logic                rst_n;
  logic                in_valid;
  logic [  CODE_W-1:0] in_code;
  logic                out_valid;
  logic                out_skip;
  logic [HDR_BITS-1:0] out_info;
  logic                out_ok;
  logic [  CODE_W-1:0] out_code;

  rdm_demap_golay u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_code (in_code),
      .i_skip (1'b0),
      .o_valid(out_valid),
      .o_skip (out_skip),
      .o_info (out_info),
      .o_code (out_code),
      .o_ok   (out_ok)
  );

  initial clk = 1'b0;

  // set by the test process, like the frame check's idle inputs
  task automatic idle();
    rst_n    = 1'b0;
    in_valid = 1'b0;
  endtask
  always #1 clk = ~clk;

  // expected results in flight
  logic [HDR_BITS-1:0] exp_info[$];
  logic                exp_ok  [$];
  int                  checked;
  int                  errors;

  always @(posedge clk) begin
    if (rst_n && out_skip) begin
      $error("golay: skip without a skip in");
      errors++;
    end
    if (rst_n && out_valid) begin
      if (exp_info.size() == 0) begin
        $error("golay: unexpected output");
        errors++;
      end else begin
        logic [HDR_BITS-1:0] info;
        logic                ok;
        info = exp_info.pop_front();
        ok   = exp_ok.pop_front();
        if (ok && out_code !== rdm_demap_sync_frame_pkg::golay_encode(info)) begin
          $error("golay: re-encoded %06h, expected %06h", out_code,
                 rdm_demap_sync_frame_pkg::golay_encode(info));
          errors++;
        end
        if (out_ok !== ok || (ok && out_info !== info)) begin
          $error("golay: got ok %0b info %03h, expected ok %0b info %03h", out_ok, out_info, ok,
                 info);
          errors++;
        end
        checked++;
      end
    end
  end

  task automatic send(input logic [HDR_BITS-1:0] info, input logic [CODE_W-1:0] error_pattern);
    int weight;
    weight = $countones(error_pattern);
    in_valid <= 1'b1;
    in_code  <= rdm_demap_sync_frame_pkg::golay_encode(info) ^ error_pattern;
    exp_info.push_back(info);
    exp_ok.push_back(weight <= 3);
    @(posedge clk);
  endtask

  task automatic run(output int result);
    int unsigned seed;
    seed     = 32'h5eed_0001;
    errors   = 0;
    checked  = 0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_code  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // every pattern of weight up to 4 on one message
    for (int a = -4; a < CODE_W; a++) begin
      for (int b = a + 1; b < CODE_W; b++) begin
        for (int c = b + 1; c < CODE_W; c++) begin
          for (int d = c + 1; d < CODE_W; d++) begin
            logic [CODE_W-1:0] pattern;
            pattern = '0;
            if (a >= 0) pattern[a] = 1'b1;
            if (b >= 0) pattern[b] = 1'b1;
            if (c >= 0) pattern[c] = 1'b1;
            if (d >= 0) pattern[d] = 1'b1;
            send(12'h5a3, pattern);
          end
        end
      end
    end
    send(12'h5a3, '0);
    in_valid <= 1'b0;
    repeat (LATENCY + 2) @(posedge clk);
    $display("golay: phase 1 checked %0d pending %0d", checked, exp_info.size());

    // every message with a random pattern of weight 0 to 4
    for (int m = 0; m < (1 << HDR_BITS); m++) begin
      logic [CODE_W-1:0] pattern;
      int                weight;
      pattern = '0;
      weight  = int'($urandom(seed) % 5);
      seed    = seed * 1103515245 + 12345;
      while ($countones(
          pattern
      ) < weight) begin
        pattern[$urandom()%CODE_W] = 1'b1;
      end
      send(HDR_BITS'(m), pattern);
      if (m % 3 == 0) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
    end

    in_valid <= 1'b0;
    repeat (LATENCY + 2) @(posedge clk);
    if (exp_info.size() != 0) begin
      $error("golay: %0d results missing", exp_info.size());
      errors++;
    end
    $display("golay: %0d words checked, %0d errors", checked, errors);
    result = errors;
  endtask

endmodule
