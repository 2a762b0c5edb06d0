`timescale 1ns / 1ps
module tb_commit;

  import rdm_pkg::*;

  localparam int LANES = 16;
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int LEN_W = 14;
  localparam int HOLD_VECTORS = 64;
  localparam longint LEAD = (6 + 1 + 30 + 11 + 10 + 5) * LANES;
  localparam longint FRAME = 300;
  localparam longint ARM_AHEAD = 450;
  localparam longint SYNC_LAG = 120;
  localparam longint OUT_LAG = 800;
  localparam longint DEMAP_LAG = 1650;
  localparam longint ONE = 64'd1 << 32;

  logic clk;
  logic rst_n;

  // environment state
  logic req;
  logic lock;
  dropout_t dropout;
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] step_active;
  decim_cfg_t decim;
  decim_cfg_t decim_active;
  logic bank;
  logic spare_free;
  logic next_valid;
  logic [31:0] next_sym;
  logic arm;
  logic [31:0] arm_sym;
  logic out_valid;
  logic [31:0] out_sym;
  logic [WORD_SYMS-1:0] out_flush;
  logic place_valid;
  logic [31:0] strobe_cnt;
  logic [COUNT_W-1:0] count;
  logic switch_done;

  commit_apply_t apply;
  logic apply_now;
  logic ictl_switch;
  logic [STEP_W-1:0] switch_step;
  logic [31:0] switch_strobe;
  logic parity;
  logic decim_flush;
  logic rescale;
  logic signed [3:0] rescale_shift;
  logic ted_hold;
  logic sync_cut;
  logic arm_hold;
  commit_stat_t stat;

  rdm_commit #(
      .LANES       (LANES),
      .HOLD_VECTORS(HOLD_VECTORS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req           (req),
      .i_sync_lock     (lock),
      .i_dropout       (dropout),
      .i_step          (step),
      .i_step_active   (step_active),
      .i_decim         (decim),
      .i_decim_active  (decim_active),
      .i_bank          (bank),
      .i_spare_free    (spare_free),
      .i_next_sym_valid(next_valid),
      .i_next_sym      (next_sym),
      .i_frame_len     (LEN_W'(FRAME)),
      .i_arm           (arm),
      .i_arm_sym       (arm_sym),
      .i_out_valid     (out_valid),
      .i_out_sym       (out_sym),
      .i_out_flush     (out_flush),
      .i_place_valid   (place_valid),
      .i_strobe_cnt    (strobe_cnt),
      .i_count         (count),
      .i_parity        (parity),
      .i_switch_done   (switch_done),
      .o_apply         (apply),
      .o_apply_now     (apply_now),
      .o_ictl_switch   (ictl_switch),
      .o_switch_step   (switch_step),
      .o_switch_strobe (switch_strobe),
      .o_decim_flush   (decim_flush),
      .o_rescale       (rescale),
      .o_rescale_shift (rescale_shift),
      .o_ted_hold      (ted_hold),
      .o_sync_cut      (sync_cut),
      .o_arm_hold      (arm_hold),
      .o_stat          (stat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // dropout watchdog, checked by the watchdog test
  logic [15:0] limit;
  logic in_valid;
  dropout_t watch;

  rdm_dropout u_watch (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_limit  (limit),
      .i_valid  (in_valid),
      .o_dropout(watch)
  );

  // a low run of the given length, with start and active checked in every cycle
  task automatic low_run(input int clocks, input bit armed, input bit report);
    for (int k = 1; k <= clocks; k++) begin
      in_valid = 1'b0;
      @(negedge clk);
      check(watch.start == (armed && report && limit != 0 && k == int'(limit) + 1),
            $sformatf("start %0b after %0d low clocks, limit %0d", watch.start, k, limit));
      check(watch.active == (armed && report && limit != 0 && k >= int'(limit) + 1),
            $sformatf("active %0b after %0d low clocks", watch.active, k));
    end
    in_valid = 1'b1;
    #0.1;
    check(watch.active == (armed && report && limit != 0 && clocks >= int'(limit) + 1),
          "active in the cycle of the returning valid");
    @(negedge clk);
    check(!watch.active && !watch.start, "active after valid returned");
  endtask

  int errors;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $display("%0t commit: %s", $time, what);
      errors++;
    end
  endtask

  // Behavioural chain: the controller places 13 or 14 strobes per clock (H = 1.2),
  // the synchronizer input trails it by SYNC_LAG symbols, arms frames ARM_AHEAD
  // symbols ahead of its input, and its output trails by OUT_LAG symbols. Frame k
  // starts at symbol FIRST + k FRAME.
  longint placed;
  longint phase;
  longint chain;
  bit switch_pending;
  longint switch_at;
  logic [STEP_W-1:0] switch_seen;
  bit rewrite_step;
  bit frame_bank[longint];
  int bank_delay;

  // on-time strobe of symbol s is 2s + skew, as after dropouts that break the alternation
  longint skew;

  localparam longint FIRST = 1000;

  // Flush words planted at the output just before the target: the word holds the
  // last 4 symbols before the target and 4 flush symbols, so it must not count as
  // the word that holds the target.
  bit plant;
  int plant_left;
  longint plant_target;
  logic [WORD_SYMS-1:0] other_flush;
  longint other_sym;

  // rdm_ictl registers the request, which the sequencer presents one clock ahead
  logic ictl_request;

  always_ff @(posedge clk) begin
    ictl_request <= rst_n && ictl_switch;
  end

  function automatic longint sync_input();
    return (placed - skew) / 2 - SYNC_LAG;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      placed = 0;
      phase = 0;
      chain = FIRST;
      switch_pending = 0;
      bank_delay = 0;
      frame_bank.delete();
      place_valid = 1'b0;
      strobe_cnt = '0;
      count = '0;
      parity = 1'b0;
      skew = 0;
      switch_done = 1'b0;
      arm = 1'b0;
      arm_sym = '0;
      next_sym = 32'(FIRST);
      out_valid = 1'b0;
      out_sym = '0;
      out_flush = '0;
      spare_free = 1'b1;
      plant_target = 64'h7fff_ffff_ffff;
    end else begin
      longint n;

      // register bank flips two clocks after its strobe
      if (bank_delay > 0) begin
        bank_delay--;
        if (bank_delay == 0) bank = !bank;
      end
      if (apply.bank) bank_delay = 2;

      // the controller's switch request and its placement
      if (ictl_request && !switch_pending) begin
        switch_pending = 1;
        switch_at = longint'(switch_strobe);
        switch_seen = switch_step;
      end
      n = ((phase % 3) == 2) ? 14 : 13;
      phase++;
      strobe_cnt = 32'(placed);
      count = COUNT_W'(n);
      parity = 1'(placed - skew);
      place_valid = 1'b1;
      switch_done = switch_pending && switch_at >= placed && switch_at < placed + n;
      if (switch_done) switch_pending = 0;
      placed += n;

      // flywheel
      arm = 1'b0;
      if (!arm_hold && chain - sync_input() < ARM_AHEAD && lock) begin
        arm = 1'b1;
        arm_sym = 32'(chain);
        frame_bank[chain] = bank;
        chain += FRAME;
      end
      next_sym = 32'(chain);
      next_valid = lock;
      out_valid = 1'b1;
      out_sym = 32'(sync_input() - OUT_LAG);

      // the inactive bank is free once every frame armed with it has passed the demapper
      spare_free = 1'b1;
      foreach (frame_bank[f]) begin
        if (frame_bank[f] != bank && f + FRAME > sync_input() - OUT_LAG - DEMAP_LAG) begin
          spare_free = 1'b0;
        end
      end
      out_flush = '0;
      if (plant && ictl_request) plant_target = (longint'(switch_strobe) - skew) / 2;
      if (plant && plant_left > 0 && sync_input() - OUT_LAG + WORD_SYMS > plant_target) begin
        out_sym = 32'(plant_target - 4);
        out_flush = 8'hf0;
        plant_left--;
      end
    end
  end

  // no bank strobe while frames armed with the inactive bank are still ahead of the demapper
  int bank_strobes;

  always @(posedge clk) begin
    #0.2;
    if (rst_n && apply.bank) begin
      bank_strobes++;
      check(spare_free, "bank strobe while frames of the inactive bank are in flight");
    end
  end

  // upstream thresholds of the commit chapter, checked at every group strobe
  bit watch_upstream;
  int upstream_seen;

  function automatic longint threshold(input int latency, input int stages);
    return (longint'(latency) * LANES) >> stages;
  endfunction

  // the matched-filter and derotator thresholds in whole vectors
  function automatic longint vector_threshold(input int latency, input int stages);
    return ((longint'(latency) + (longint'(1) << stages) - 1) >> stages) * LANES;
  endfunction

  always @(posedge clk) begin
    #0.2;
    if (rst_n && watch_upstream && (apply.front || apply.derot || apply.mfilt) && !switch_done) begin
      longint strobes;
      longint samples;
      int k;
      k = int'(decim_active.stages);
      strobes = 2 * (longint'(switch_strobe) / 2) - placed;
      samples = (strobes * longint'(step_active)) >>> 32;
      if (apply.mfilt) begin
        check(samples <= vector_threshold(10 + 4, k),
              $sformatf("mfilt applied %0d samples before the switch", samples));
        upstream_seen++;
      end
      if (apply.derot) begin
        check(samples <= vector_threshold(10 + 11 + 5, k),
              $sformatf("derot applied %0d samples before the switch", samples));
        upstream_seen++;
      end
      if (apply.front) begin
        check(samples <= threshold(10 + 11 + 6 + 1 + 4 + 6 * k, k),
              $sformatf("front applied %0d samples before the switch", samples));
        check(apply.decim, "decim group not applied with the front group");
        upstream_seen++;
      end
    end
  end

  // expected target of a request in clock t, from the rule of the chapter
  function automatic longint expected_target(longint placed_now, longint next_now);
    longint p;
    p = next_now;
    while (2 * p + skew - placed_now < LEAD) p += FRAME;
    return p;
  endfunction

  // A lost mid-symbol instant moves the skew down and is seen as an on-time instant where a
  // mid-symbol one was due, so each step waits for a placement that starts with the right kind.
  task automatic shift_skew(int delta);
    repeat (delta < 0 ? -delta : delta) begin
      do @(posedge clk); while (1'(placed - skew) != (delta < 0));
      skew += delta < 0 ? -1 : 1;
    end
    repeat (50) @(negedge clk);
  endtask

  task automatic pulse_req();
    @(negedge clk);
    req = 1'b1;
    @(negedge clk);
    req = 1'b0;
  endtask

  // one commit in lock, with the order of the group strobes checked
  task automatic locked_commit(input longint at_lead, output longint target);
    longint want;
    longint placed_req;
    longint next_req;
    logic bank_before;
    longint fired[7];
    longint left_at[7];
    int cycles;
    commit_apply_t seen;
    logic [STEP_W-1:0] step_req;
    logic [STEP_W-1:0] step_ted;

    // wait until the next unarmed start lies at_lead strobes beyond the threshold
    forever begin
      @(negedge clk);
      #0.1;
      if (2 * longint'(next_sym) + skew - placed == LEAD + at_lead) break;
      if (2 * longint'(next_sym) + skew - placed < LEAD + at_lead
          && 2 * longint'(next_sym) + skew - placed > LEAD + at_lead - 28) break;
    end
    req = 1'b1;
    placed_req = longint'(strobe_cnt) + longint'(count);
    next_req = longint'(next_sym);
    want = expected_target(placed_req, next_req);
    bank_before = bank;
    step_req = step;
    @(negedge clk);
    req = 1'b0;
    if (rewrite_step) step = step + STEP_W'(ONE / 1000);

    seen = '0;
    foreach (fired[g]) fired[g] = -1;
    cycles = 0;
    while (!stat.done && cycles < 20000) begin
      @(posedge clk);
      #0.1;
      cycles++;
      if (apply.front) fired[6] = cycles;
      if (apply.decim) fired[5] = cycles;
      if (apply.derot) fired[4] = cycles;
      if (apply.mfilt) fired[3] = cycles;
      if (apply.ted) begin
        fired[2] = cycles;
        step_ted = switch_step;
      end
      if (apply.front) left_at[6] = longint'(switch_strobe) - placed;
      if (apply.derot) left_at[4] = longint'(switch_strobe) - placed;
      if (apply.mfilt) left_at[3] = longint'(switch_strobe) - placed;
      if (apply.bank) fired[1] = cycles;
      if (apply.other) begin
        fired[0] = cycles;
        check(!apply_now, "other group of a commit in lock marked as applied at once");
        other_flush = out_flush;
        other_sym = longint'(out_sym);
      end
      check((apply & seen) == '0, "a group applied twice");
      check(!sync_cut, "a commit in lock cut the frame");
      seen = seen | apply;
    end
    check(stat.done, "commit in lock never finished");
    check(seen == '1, $sformatf("groups applied %b", seen));
    target = (longint'(switch_strobe) - skew) / 2;
    check(!frame_bank.exists(target - FRAME) || sync_input() - OUT_LAG - DEMAP_LAG >= target,
          $sformatf("done with the demapper at %0d, before the target %0d",
                    sync_input() - OUT_LAG - DEMAP_LAG, target));
    if (target != want && target != want + FRAME) begin
      check(0, $sformatf("target %0d, expected %0d", target, want));
    end
    check(longint'(switch_strobe) == 2 * target + skew, "switch strobe is not the on-time strobe");
    check(fired[6] <= fired[4] && fired[4] <= fired[3] && fired[3] <= fired[2],
          $sformatf("upstream order front %0d derot %0d mfilt %0d ted %0d", fired[6], fired[4],
                    fired[3], fired[2]));
    check(fired[2] <= fired[0], "other before the switch");
    check(switch_seen == step_req, $sformatf(
          "switched to step 0x%0h, shadow step at the request 0x%0h", switch_seen, step_req));
    check(step_ted == switch_seen, $sformatf(
          "ted group loads step 0x%0h, switched step 0x%0h", step_ted, switch_seen));
    $display("strobes left at front %0d derot %0d mfilt %0d", left_at[6], left_at[4], left_at[3]);
    check(frame_bank.exists(target) && frame_bank[target] != bank_before,
          "target frame not armed with the new bank");
    check(!frame_bank.exists(target - FRAME) || frame_bank[target - FRAME] == bank_before,
          "frame before the target armed with the new bank");
    $display("commit in lock: lead offset %0d, target %0d (rule %0d), strobes %0d", at_lead,
             target, want, fired[2]);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    req = 1'b0;
    lock = 1'b0;
    dropout = '0;
    step = STEP_W'(ONE + ONE / 5);
    step_active = STEP_W'(ONE + ONE / 5);
    decim = '0;
    decim_active = '0;
    bank = 1'b0;
    limit = 16'd10;
    in_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  string test;
  longint target;

  initial begin
    errors = 0;
    plant = 1'b0;
    plant_left = 0;
    rewrite_step = 1'b0;
    watch_upstream = 1'b0;
    upstream_seen = 0;
    bank_strobes = 0;
    if (!$value$plusargs("test=%s", test)) test = "unlocked";
    reset_all();
    repeat (3) @(negedge clk);
    case (test)
      "unlocked": begin
        // first clock after reset accepts the request
        reset_all();
        req = 1'b1;
        @(negedge clk);
        req = 1'b0;
        check(apply == '1 && apply_now && !sync_cut, "unlocked commit is not immediate");
        check(!stat.done && !stat.pending && !stat.in_flight, "status while an unlocked commit applies");
        @(negedge clk);
        check(stat.done && !stat.pending && !stat.in_flight, "status after an unlocked commit");
        // a second commit makes done fall and rise again, so its interrupt is raised
        pulse_req();
        check(apply == '1 && !stat.done, "second unlocked commit");
        @(negedge clk);
        check(stat.done, "done after the second unlocked commit");
      end
      "lead": begin
        lock = 1'b1;
        repeat (200) @(negedge clk);
        // R4: just under the lead, then just over it
        locked_commit(-2, target);
        repeat (50) @(negedge clk);
        locked_commit(26, target);
        repeat (50) @(negedge clk);
        locked_commit(200, target);
      end
      "step_rewrite": begin
        logic [STEP_W-1:0] step_req;
        // immediate: the step of the request clock, not the one written a clock later
        step_req = step;
        req = 1'b1;
        @(negedge clk);
        req = 1'b0;
        step = step + STEP_W'(ONE / 1000);
        check(apply.ted && switch_step == step_req, "immediate commit took a later step");
        @(negedge clk);

        // in lock: ICTL_STEP rewritten between the request and the switch
        lock = 1'b1;
        repeat (200) @(negedge clk);
        rewrite_step = 1'b1;
        locked_commit(100, target);
        locked_commit(180, target);
        rewrite_step = 1'b0;
        locked_commit(60, target);
      end
      "back_to_back": begin
        lock = 1'b1;
        repeat (200) @(negedge clk);
        pulse_req();
        @(negedge clk);
        check(stat.in_flight, "first commit not in flight");
        pulse_req();
        check(stat.pending && stat.in_flight, "second request not pending behind the first");
        pulse_req();
        wait (!stat.in_flight);
        check(!stat.done, "done set while a request is pending");
        @(negedge clk);
        @(negedge clk);
        check(stat.in_flight && !stat.pending, "second commit did not start after the first");
        wait (stat.done);
        @(negedge clk);
        check(!stat.in_flight && !stat.pending, "a third commit started");
      end
      "drain": begin
        // a second request as soon as the bank flips waits until the first target has
        // passed the demapper, and a commit cut short by a loss of lock holds the next one
        // back the same way
        logic bank_before;
        lock = 1'b1;
        repeat (200) @(negedge clk);
        bank_before = bank;
        pulse_req();
        wait (bank != bank_before);
        pulse_req();
        check(stat.pending && stat.in_flight, "second request not pending while the first drains");
        wait (stat.done);
        check(bank == bank_before, "second commit did not flip the bank back");
        @(negedge clk);
        bank_before = bank;
        pulse_req();
        wait (bank != bank_before);
        @(negedge clk);
        lock = 1'b0;
        @(negedge clk);
        @(negedge clk);
        check(stat.done && !spare_free, "loss of lock with the old bank in flight");
        pulse_req();
        check(apply == '0 && stat.pending, "immediate commit applied with the old bank in flight");
        wait (apply.bank);
        @(negedge clk);
        @(negedge clk);
        check(stat.done, "immediate commit not done after the bank freed");
        check(bank_strobes == 4, $sformatf("%0d bank strobes, expected 4", bank_strobes));
      end
      "decim": begin
        lock = 1'b1;
        repeat (200) @(negedge clk);
        decim.stages = 3'd2;
        decim_active.stages = 3'd0;
        pulse_req();
        check(apply == '1 && decim_flush && rescale && rescale_shift == 4'sd2 && sync_cut,
              "decimation change");
        decim_active = decim;
        @(negedge clk);
        check(ted_hold && stat.in_flight && !stat.done, "hold after a decimation change");
        repeat (HOLD_VECTORS - 2) @(negedge clk);
        check(ted_hold, "hold ended early");
        repeat (4) @(negedge clk);
        check(!ted_hold && stat.done, "hold not ended after HOLD_VECTORS vectors");
      end
      "lock_loss": begin
        lock = 1'b1;
        repeat (200) @(negedge clk);
        pulse_req();
        repeat (5) @(negedge clk);
        check(stat.in_flight, "not in flight");
        lock = 1'b0;
        @(negedge clk);
        @(negedge clk);
        check(stat.done && !stat.in_flight, "loss of lock did not finish the commit");
      end
      "dropout": begin
        lock = 1'b1;
        repeat (200) @(negedge clk);
        // the dropout cuts the frame in progress and the synchronizer relocks later
        dropout = '{start: 1'b1, active: 1'b1};
        lock = 1'b0;
        @(negedge clk);
        dropout.start = 1'b0;
        repeat (20) @(negedge clk);
        dropout = '0;
        repeat (300) @(negedge clk);
        lock = 1'b1;
        repeat (200) @(negedge clk);
        plant = 1'b1;
        plant_left = 3;
        locked_commit(100, target);
        check(plant_left == 0, "flush words were not planted before the target");
        check(other_flush == '0 && other_sym + WORD_SYMS > target,
              $sformatf("other applied at output symbol %0d flags %b, target %0d", other_sym,
                        other_flush, target));
      end
      "skew": begin
        // breaks of the on/mid alternation, one per placement, between commits in lock
        lock = 1'b1;
        repeat (200) @(negedge clk);
        shift_skew(1);
        locked_commit(100, target);
        shift_skew(-2);
        locked_commit(60, target);
        shift_skew(3);
        locked_commit(140, target);
      end
      "reset_mid": begin
        lock = 1'b1;
        repeat (200) @(negedge clk);
        pulse_req();
        repeat (5) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        check(stat == '0 && apply == '0 && !ictl_switch && !arm_hold, "state after reset");
        locked_commit(100, target);
      end
      "watchdog": begin
        // not armed before the first valid
        low_run(40, 1'b0, 1'b1);
        low_run(10, 1'b1, 1'b0);
        low_run(11, 1'b1, 1'b1);
        low_run(300, 1'b1, 1'b1);
        limit = 16'd1;
        low_run(1, 1'b1, 1'b0);
        low_run(2, 1'b1, 1'b1);
        limit = 16'd0;
        low_run(100, 1'b1, 1'b0);
        limit = 16'd4;
        // reset in the middle of a gap, then an access in the first clock after it
        in_valid = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        check(watch == '0, "watchdog outputs after reset");
        low_run(10, 1'b0, 1'b1);
        low_run(5, 1'b1, 1'b1);
      end
      "upstream_thresholds": begin
        // every upstream group switches by its own threshold, at no decimation and at two stages
        lock = 1'b1;
        watch_upstream = 1'b1;
        repeat (200) @(negedge clk);
        locked_commit(100, target);
        repeat (50) @(negedge clk);
        decim.stages = 3'd2;
        decim_active.stages = 3'd2;
        locked_commit(200, target);
        check(upstream_seen == 6, $sformatf("%0d upstream strobes checked, expected 6", upstream_seen));
      end
      "reset_hold": begin
        // reset held with a request and a decimation change at the input: every output stays at rest
        lock = 1'b1;
        repeat (200) @(negedge clk);
        pulse_req();
        repeat (5) @(negedge clk);
        rst_n = 1'b0;
        decim.stages = 3'd1;
        req = 1'b1;
        repeat (6) begin
          @(negedge clk);
          check(apply == '0 && !ictl_switch && !decim_flush && !rescale && !sync_cut,
                "group strobes during reset");
          check(!ted_hold && !arm_hold && stat == '0, "status during reset");
        end
        req = 1'b0;
        decim.stages = 3'd0;
        rst_n = 1'b1;
        check(apply == '0 && !ictl_switch && !decim_flush && !rescale && !sync_cut,
              "group strobes in the first clock after reset");
        check(!ted_hold && !arm_hold && stat == '0, "status in the first clock after reset");
        locked_commit(100, target);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    repeat (5) @(negedge clk);
    if (errors != 0) $fatal(1, "TEST FAILED (%0d errors)", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "watchdog");
  end

endmodule
