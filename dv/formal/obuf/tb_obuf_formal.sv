module tb_obuf_formal;
  import rdm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int cycles = 200000;
  int seed = 1;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // mode 0 sends whole frames only, mode 1 adds cut markers, stale frames and dropouts, and
  // mode 2 repeats mode 1 on three rows, where the row pointers wrap short of a power of two;
  // modes 3 and 4 repeat it on two RAM banks of 2 and 1 rows and of 4 and 2 rows
  localparam int MODES = 5;
  localparam int ROWS_OF[MODES] = '{4, 4, 3, 3, 6};
  localparam int BANK_ROWS_OF[MODES] = '{256, 256, 256, 2, 4};

  for (genvar m = 0; m < MODES; m++) begin : g_mode
    logic       valid;
    beat_info_t info;
    dropout_t   dropout;
    logic       tready;
    int         stall_left = 0;
    int         dropout_left = 0;
    int         frames_out = 0;
    int         pad_beats = 0;
    int         drops = 0;
    int         max_level = 0;

    rdm_obuf_formal #(
        .PADS     (m != 0),
        .ROWS     (ROWS_OF[m]),
        .BANK_ROWS(BANK_ROWS_OF[m])
    ) u_props (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_valid  (valid),
        .i_info   (info),
        .i_dropout(dropout),
        .i_tready (tready)
    );

    // model state the stimulus follows
    logic                  model_open;
    logic [     BEATS_W:0] model_left;
    logic [FRAME_ID_W-1:0] model_id;
    logic                  model_beat;

    assign model_open = u_props.open_r;
    assign model_left = u_props.left_r;
    assign model_id   = u_props.open_id_r;
    assign model_beat = u_props.beat_r;

    task automatic drive();
      int declared;
      int left;
      valid = 1'b0;
      info = '0;
      info.count = SYM_CNT_W'(pick(0, 15));
      dropout.start = 1'b0;
      if (dropout_left > 0) begin
        dropout_left--;
        dropout.active = dropout_left > 0;
        return;
      end
      dropout.active = 1'b0;
      if (m != 0 && pick(0, 999) < 3) begin
        dropout_left   = pick(1, 12);
        dropout.start  = 1'b1;
        dropout.active = 1'b1;
        return;
      end
      if (pick(0, 99) < 30) return;
      if (model_open && !(m != 0 && pick(0, 99) < 2)) begin
        valid = 1'b1;
        left = int'(model_left);
        info.frame_id = (pick(0, 99) < 3) ? FRAME_ID_W'($urandom) : model_id;
        info.last = pick(0, 99) < 5 || (left == 1 && pick(0, 1) == 1);
        info.aborted = pick(0, 99) < 20;
      end else if (!model_beat) begin
        valid = 1'b1;
        info.first = pick(0, 99) < 90;
        info.frame_id = FRAME_ID_W'($urandom);
        info.beats = BEATS_W'(pick(0, 99) < 5 ? pick(200, 1023) : pick(0, 40));
        declared = info.beats == '0 ? 1 : int'(info.beats);
        left = info.first ? declared : 1;
        info.last = pick(0, 99) < 10;
        info.aborted = pick(0, 99) < 20;
      end
      if (m == 0 && info.last && info.aborted && (left != 1 || info.count == '0)) begin
        info.aborted = 1'b0;
      end
    endtask

    task automatic drive_ready();
      if (stall_left > 0) begin
        stall_left--;
        tready = 1'b0;
      end else begin
        if (pick(0, 999) < 3) stall_left = pick(1, 600);
        tready = pick(0, 99) < 85;
      end
    endtask

    initial begin
      valid = 1'b0;
      info = '0;
      dropout = '0;
      tready = 1'b0;
      forever begin
        @(negedge clk);
        drive();
        drive_ready();
      end
    end

    always @(posedge clk) begin
      if (rst_n && u_props.handshake && u_props.tlast) frames_out++;
      if (rst_n && u_props.handshake && !u_props.tdata[0+:16]) pad_beats++;
      if (rst_n && u_props.evt.frame_drop) drops++;
      if (int'(u_props.stat.level) > max_level) max_level = int'(u_props.stat.level);
    end
  end

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      rst_n = pick(0, 19999) != 0;
    end
    $display("whole frames: out %0d, drops %0d; with pads: out %0d, pad beats %0d, drops %0d",
             g_mode[0].frames_out, g_mode[0].drops, g_mode[1].frames_out, g_mode[1].pad_beats,
             g_mode[1].drops);
    $display("three rows: out %0d, pad beats %0d, drops %0d", g_mode[2].frames_out,
             g_mode[2].pad_beats, g_mode[2].drops);
    $display("banks of 2 and 1 rows: out %0d, pad beats %0d, drops %0d", g_mode[3].frames_out,
             g_mode[3].pad_beats, g_mode[3].drops);
    $display("banks of 4 and 2 rows: out %0d, pad beats %0d, drops %0d", g_mode[4].frames_out,
             g_mode[4].pad_beats, g_mode[4].drops);
    if (g_mode[0].frames_out == 0 || g_mode[0].drops == 0 || g_mode[1].pad_beats == 0
        || g_mode[2].frames_out == 0 || g_mode[2].pad_beats == 0 || g_mode[3].frames_out == 0
        || g_mode[3].pad_beats == 0 || g_mode[4].frames_out == 0 || g_mode[4].pad_beats == 0) begin
      $fatal(1, "stimulus too weak");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
