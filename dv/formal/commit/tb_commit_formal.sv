module tb_commit_formal;
  import rdm_pkg::*;

  localparam int LANES = TM_LANES;
  localparam int COUNT_W = $clog2(LANES + 1);

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       req;
  logic                       sync_lock;
  dropout_t                   dropout;
  logic       [   STEP_W-1:0] step;
  decim_cfg_t                 decim;
  decim_cfg_t                 decim_active;
  logic                       bank;
  logic                       spare_free;
  logic                       next_sym_valid;
  logic       [         31:0] next_sym;
  logic                       arm;
  logic       [         31:0] arm_sym;
  logic                       out_valid;
  logic       [         31:0] out_sym;
  logic       [WORD_SYMS-1:0] out_flush;
  logic                       place_valid;
  logic       [         31:0] strobe_cnt;
  logic       [  COUNT_W-1:0] count;
  logic                       parity;
  logic                       switch_done;

  always #1 clk = ~clk;

  rdm_commit_formal u_props (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req           (req),
      .i_sync_lock     (sync_lock),
      .i_dropout       (dropout),
      .i_step          (step),
      .i_step_active   (step),
      .i_decim         (decim),
      .i_decim_active  (decim_active),
      .i_bank          (bank),
      .i_spare_free    (spare_free),
      .i_next_sym_valid(next_sym_valid),
      .i_next_sym      (next_sym),
      .i_frame_len     (14'd300),
      .i_arm           (arm),
      .i_arm_sym       (arm_sym),
      .i_out_valid     (out_valid),
      .i_out_sym       (out_sym),
      .i_out_flush     (out_flush),
      .i_place_valid   (place_valid),
      .i_strobe_cnt    (strobe_cnt),
      .i_count         (count),
      .i_parity        (parity),
      .i_switch_done   (switch_done)
  );

  int cycles = 200000;
  int commits = 0;
  int placed = 0;
  int flip_at = -1;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // a chain that moves on: strobes, symbols, frames armed ahead, a register bank that flips
  task automatic drive(int c);
    req = pick(0, 199) == 0;
    if (pick(0, 999) == 0) sync_lock = !sync_lock;
    dropout.start = 1'b0;
    dropout.active = pick(0, 999) < 2;
    step = STEP_W'({$urandom, $urandom});
    if (pick(0, 299) == 0) decim.stages = 3'(pick(0, 5));
    if (u_props.apply.decim) decim_active = decim;
    count = COUNT_W'(pick(0, LANES));
    strobe_cnt = strobe_cnt + 32'(count);
    place_valid = pick(0, 3) != 0;
    // the alternation breaks only while no commit is placed, as the proof assumes
    parity = u_props.u_dut.state_r == 0 ? strobe_cnt[0] : u_props.u_dut.next_parity_r;
    next_sym_valid = 1'b1;
    next_sym = strobe_cnt / 2 + 32'd600;
    arm = pick(0, 99) == 0 && !u_props.arm_hold;
    arm_sym = next_sym;
    out_valid = pick(0, 1) == 1;
    out_sym = strobe_cnt / 2;
    out_flush = pick(0, 19) == 0 ? WORD_SYMS'($urandom) : '0;
    switch_done = u_props.ictl_switch && pick(0, 49) == 0;
    if (u_props.apply.bank) flip_at = c + pick(1, 6);
    if (c == flip_at) bank = !bank;
    // the inactive bank stays in use for a while after each flip
    if (c == flip_at) spare_free = 1'b0;
    else if (pick(0, 99) == 0) spare_free = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && u_props.stat.done && !$past(u_props.stat.done)) commits++;
  end

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    req = 1'b0;
    sync_lock = 1'b1;
    dropout = '0;
    step = '0;
    decim = '0;
    decim_active = '0;
    bank = 1'b0;
    spare_free = 1'b1;
    next_sym_valid = 1'b0;
    next_sym = '0;
    arm = 1'b0;
    arm_sym = '0;
    out_valid = 1'b0;
    out_sym = '0;
    out_flush = '0;
    place_valid = 1'b0;
    strobe_cnt = '0;
    count = '0;
    parity = 1'b0;
    switch_done = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      rst_n = pick(0, 19999) != 0;
      drive(c);
    end
    $display("commits %0d", commits);
    if (commits == 0) $fatal(1, "no commit finished");
    $display("TEST PASSED");
    $finish;
  end

endmodule
