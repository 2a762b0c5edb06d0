  // reset, first access after reset, transfer held across reset
  task automatic test_reset();
    logic [31:0] data;

    // setup phase in the first cycle after reset ends
    @(negedge i_clk);
    rst_n = 1'b0;
    clocks(4);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'(reg_offset("ID"));
    #1;
    if (pready) fail("pready high in the first cycle after reset");
    @(negedge i_clk);
    penable = 1'b1;
    #1;
    if (!pready) fail("first access after reset is not zero-wait");
    check("ID in the first access after reset", prdata, rdm_reg_reset(rdm_reg_find("ID"), 1));
    if (pslverr) fail("pslverr on the first access after reset");
    @(posedge i_clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;

    // a write held in its access phase across a reset completes after it
    @(negedge i_clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'(reg_offset("FRONT_DC"));
    pwdata = 32'h1234_5678;
    pstrb = 4'hF;
    @(negedge i_clk);
    penable = 1'b1;
    rst_n = 1'b0;
    for (int c = 0; c < 3; c++) begin
      #1;
      if (pready) fail("pready high with a transfer in reset");
      @(negedge i_clk);
    end
    rst_n = 1'b1;
    #1;
    if (pready) fail("pready high in the first cycle after reset, transfer held");
    @(negedge i_clk);
    #1;
    if (!pready) fail("held transfer does not complete after reset");
    @(posedge i_clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    rd(16'(reg_offset("FRONT_DC")), data);
    check("FRONT_DC written by the held transfer", data, 32'h1234_5678);
    wr(16'(reg_offset("FRONT_DC")), rdm_reg_reset(rdm_reg_find("FRONT_DC"), 1));
  endtask

  // access types and byte strobes of every register
  task automatic test_access();
    logic [31:0] data;
    logic [31:0] want;

    for (int i = 0; i < rdm_reg_count(); i++) begin
      string       name;
      logic [15:0] addr;
      logic [31:0] reset_value;
      logic [31:0] writable;
      bit          checked;
      bit          ones_bad;

      name = rdm_reg_name(i);
      addr = 16'(rdm_reg_offset(i));
      reset_value = rdm_reg_reset(i, int'(GATEWAY));
      writable = rdm_reg_writable(i);

      case (rdm_reg_access(i))
        ACCESS_RO: begin
          wr(addr, 32'hFFFF_FFFF, 1'b1);
          // the all-ones write to CAP_CTRL has armed the capture, so its status has moved
          if (rdm_reg_kind(i) != KIND_STATUS && name != "CAP_STATUS")
            rd_check(addr, reset_value, {name, " after RO write"});
        end
        ACCESS_RW: begin
          // all ones is legal except where a checked field makes it illegal
          checked = name == "FRAME_LEN" || name == "DECIM" || name == "FRAME_MODE";
          ones_bad = name == "FRAME_LEN" || name == "DECIM" || (name == "FRAME_MODE" && !HAS_APSK);
          wr(addr, 32'hFFFF_FFFF, ones_bad);
          rd_check(addr, ones_bad ? reset_value : writable, {name, " after all-ones write"});
          if (!checked) begin
            wr(addr, 32'h0000_0000);
            rd_check(addr, 32'h0, {name, " after zero write"});
            wr(addr, 32'hA5C3_3C5A, 1'b0, 4'b0101);
            rd_check(addr, 32'h00C3_005A & writable, {name, " after strobed write"});
            wr(addr, 32'hFFFF_FFFF, 1'b0, 4'b0000);
            rd_check(addr, 32'h00C3_005A & writable, {name, " after write with no strobe"});
          end
          wr(addr, reset_value);
          rd_check(addr, reset_value, {name, " restored"});
        end
        ACCESS_W1P: begin
          rd_check(addr, 32'h0, {name, " reads zero"});
        end
        default: ;
      endcase
    end

    for (int k = 0; k < rdm_coef_count(); k++) begin
      logic [15:0] addr;
      addr = 16'(rdm_coef_offset(k));
      wr(addr, 32'hFFFF_FFFF);
      want = 32'(field("MFILT_COEF.COEF", 32'hFFFF_FFFF));
      rd_check(addr, want, $sformatf("MFILT_COEF_%0d all ones", k));
      wr(addr, rdm_coef_reset(k));
    end
  endtask

  // every pslverr case
  task automatic test_errors();
    logic [31:0] data;
    logic [15:0] unmapped[$] = '{
        16'h0018, 16'h00FC, 16'h0158, 16'h01FC, 16'h0214, 16'h022C, 16'h0230, 16'h0250,
        16'h0274, 16'h0288, 16'h02FC, 16'h0364, 16'h0388, 16'h03B0, 16'h03C4, 16'h03E8,
        16'h040C, 16'h0428, 16'h044C, 16'h0508, 16'h0FFC, 16'h10B8, 16'h2000, 16'h7FFC,
        16'hC000, 16'hFFFC};
    logic [15:0] misaligned[$] = '{16'h0001, 16'h0002, 16'h0003, 16'h0206, 16'h1001, 16'h8002};
    int          len_addr;
    int          mode_addr;
    int          decim_addr;
    int          lo_addr;
    int          hi_addr;
    int          ctrl_addr;
    int          commit;

    foreach (unmapped[j]) begin
      rd(unmapped[j], data, 1'b1);
      wr(unmapped[j], 32'hFFFF_FFFF, 1'b1);
    end

    // misaligned, including one that would hit a writable word
    foreach (misaligned[j]) begin
      rd(misaligned[j], data, 1'b1);
      wr(misaligned[j], 32'hFFFF_FFFF, 1'b1);
    end
    rd_check(16'(reg_offset("FRONT_DC")), rdm_reg_reset(rdm_reg_find("FRONT_DC"), 1),
             "FRONT_DC after misaligned write");

    // capture window
    rd(16'(rdm_const("CAP_DATA_FIRST")), data, 1'b1);
    rd(16'(rdm_const("CAP_DATA_LAST")), data, 1'b1);
    wr(16'(rdm_const("CAP_DATA_FIRST")), 32'h1, 1'b1);
    wr(16'(rdm_const("CAP_DATA_LAST")), 32'h1, 1'b1);

    // counters are not read-only, the rest of the read-only set is covered by the access test
    len_addr = reg_offset("FRAME_LEN");
    mode_addr = reg_offset("FRAME_MODE");
    decim_addr = reg_offset("DECIM");

    // frame length ranges, on the merged word
    begin
      int uw_min = rdm_const("UW_LEN_MIN");
      int uw_max = rdm_const("UW_LEN_MAX");
      int dl_min = rdm_const("DATA_LEN_MIN");
      int dl_max = rdm_const("DATA_LEN_MAX");
      logic [31:0] legal;
      legal = 32'(uw_min) | (32'(dl_min) << 16);
      wr(16'(len_addr), legal);
      rd_check(16'(len_addr), legal, "FRAME_LEN at both minima");
      wr(16'(len_addr), 32'(uw_min - 1) | (32'(dl_min) << 16), 1'b1);
      wr(16'(len_addr), 32'(uw_max + 1) | (32'(dl_min) << 16), 1'b1);
      wr(16'(len_addr), 32'(uw_min) | (32'(dl_min - 1) << 16), 1'b1);
      wr(16'(len_addr), 32'(uw_min) | (32'(dl_max + 1) << 16), 1'b1);
      wr(16'(len_addr), 32'(uw_min - 1), 1'b1, 4'b0001);
      wr(16'(len_addr), 32'(dl_max + 1) << 16, 1'b1, 4'b1100);
      rd_check(16'(len_addr), legal, "FRAME_LEN after refused writes");
      wr(16'(len_addr), 32'(uw_max) | (32'(dl_max) << 16));
      rd_check(16'(len_addr), 32'(uw_max) | (32'(dl_max) << 16), "FRAME_LEN at both maxima");
      wr(16'(len_addr), rdm_reg_reset(rdm_reg_find("FRAME_LEN"), 1));
    end

    // apsk only where the build has it
    wr(16'(mode_addr), 32'(rdm_const("MOD_16APSK")), !HAS_APSK);
    wr(16'(mode_addr), 32'(rdm_const("MOD_32APSK")), !HAS_APSK);
    rd_check(16'(mode_addr), HAS_APSK ? 32'(rdm_const("MOD_32APSK"))
             : rdm_reg_reset(rdm_reg_find("FRAME_MODE"), 1), "FRAME_MODE after apsk writes");
    wr(16'(mode_addr), rdm_reg_reset(rdm_reg_find("FRAME_MODE"), 1));

    // decimation factor
    wr(16'(decim_addr), 32'(rdm_const("DECIM_MAX")));
    wr(16'(decim_addr), 32'(rdm_const("DECIM_MAX") + 1), 1'b1);
    rd_check(16'(decim_addr), 32'(rdm_const("DECIM_MAX")), "DECIM after refused write");
    wr(16'(decim_addr), rdm_reg_reset(rdm_reg_find("DECIM"), 1));

    // step range at a commit request
    lo_addr = reg_offset("ICTL_STEP_LO");
    hi_addr = reg_offset("ICTL_STEP_HI");
    ctrl_addr = reg_offset("CTRL");
    commit = rdm_const("CTRL_COMMIT");
    begin
      logic [33:0] steps[$];
      bit          bad[$];
      logic [33:0] min_step;
      logic [33:0] max_step;
      min_step = {2'(rdm_const("STEP_MIN_HI")), 32'(rdm_const("STEP_MIN_LO"))};
      max_step = {2'(rdm_const("STEP_MAX_HI")), 32'(rdm_const("STEP_MAX_LO"))};
      steps = '{min_step - 1, min_step, max_step, max_step + 1, 34'h0, 34'h3_FFFF_FFFF};
      bad = '{1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};
      foreach (steps[j]) begin
        wr(16'(lo_addr), steps[j][31:0]);
        wr(16'(hi_addr), 32'(steps[j][33:32]));
        wr(16'(ctrl_addr), 32'(commit), bad[j]);
        if (commit_req !== !bad[j]) fail("commit request does not follow the step check");
        clocks(3);
        rd(16'(reg_offset("COMMIT_STATUS")), data);
        if (field("COMMIT_STATUS.PENDING", data) != 0) fail("commit pending after a step check");
        if (!bad[j] && ictl_cfg.step !== steps[j]) fail("legal step not committed");
        if (bad[j] && ictl_cfg.step === steps[j]) fail("illegal step committed");
      end
      wr(16'(lo_addr), rdm_reg_reset(rdm_reg_find("ICTL_STEP_LO"), 1));
      wr(16'(hi_addr), rdm_reg_reset(rdm_reg_find("ICTL_STEP_HI"), 1));
      wr(16'(ctrl_addr), 32'(commit));
      clocks(2);
    end
  endtask

  // a random coefficient inside its tap's range, as the 16-bit field
  function automatic logic [31:0] coef_random(input int k);
    int half;
    half = 1 << (rdm_coef_width(k) - 1);
    return {16'h0000, 16'($urandom_range(2 * half - 1, 0) - half)};
  endfunction

  localparam int COEF_SETS[7] = '{5, 10, 15, 20, 25, 30, 35};

  // coefficient ranges by tap, on the merged word, and the committed filter sets
  task automatic test_coef_range();
    logic [31:0] data;
    for (int k = 0; k < rdm_coef_count(); k++) begin
      logic [15:0] addr;
      int          half;
      logic [31:0] high;
      logic [31:0] low;
      addr = 16'(rdm_coef_offset(k));
      half = 1 << (rdm_coef_width(k) - 1);
      high = 32'(half - 1);
      low = {16'h0000, 16'(-half)};
      wr(addr, high);
      rd_check(addr, high, $sformatf("MFILT_COEF_%0d at its maximum", k));
      wr(addr, 32'(half), 1'b1);
      wr(addr, 32'h0000_7FFF, 1'b1);
      // a high byte alone that would take the value out of range
      wr(addr, 32'h0000_8000, 1'b1, 4'b0010);
      rd_check(addr, high, $sformatf("MFILT_COEF_%0d after refused writes", k));
      wr(addr, low);
      rd_check(addr, low, $sformatf("MFILT_COEF_%0d at its minimum", k));
      wr(addr, {16'h0000, 16'(-half - 1)}, 1'b1);
      wr(addr, 32'h0000_8000, 1'b1);
      wr(addr, 32'h0000_7F00, 1'b1, 4'b0010);
      rd_check(addr, low, $sformatf("MFILT_COEF_%0d after refused writes", k));
      // bits 31:16 are not part of the field and are not checked
      wr(addr, 32'hFFFF_0000 | high);
      rd_check(addr, high, $sformatf("MFILT_COEF_%0d with upper bits written", k));
      wr(addr, rdm_coef_reset(k));
    end

    foreach (COEF_SETS[j]) begin
      string       path;
      int          fd;
      logic [31:0] set[MFILT_COEFS];
      path = $sformatf("dv/tests/cases/mfilt_rrc_r%02d_sps2p4.txt", COEF_SETS[j]);
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: coefficient file %s not found", path);
      for (int k = 0; k < MFILT_COEFS; k++) begin
        string line;
        int    n;
        do begin
          line = "";
          n = $fgets(line, fd);
        end while (n > 0 && (line.len() < 2 || line[0] == "#"));
        if (n <= 0 || $sscanf(line, "%h", set[k]) != 1)
          $fatal(1, "TEST FAILED: coefficient file %s ends before tap %0d", path, k);
      end
      $fclose(fd);
      for (int k = 0; k < MFILT_COEFS; k++) wr(16'(rdm_coef_offset(k)), set[k]);
      for (int k = 0; k < MFILT_COEFS; k++) begin
        rd(16'(rdm_coef_offset(k)), data);
        check($sformatf("%s coef[%0d] read back", path, k), data, set[k]);
      end
      wr(16'(reg_offset("CTRL")), 32'(rdm_const("CTRL_COMMIT")));
      clocks(3);
      for (int k = 0; k < MFILT_COEFS; k++) begin
        check($sformatf("%s coef[%0d] committed", path, k), 32'(mfilt_cfg.coef[k]), set[k]);
      end
    end
    for (int k = 0; k < rdm_coef_count(); k++) begin
      wr(16'(rdm_coef_offset(k)), rdm_coef_reset(k));
    end
    wr(16'(reg_offset("CTRL")), 32'(rdm_const("CTRL_COMMIT")));
    clocks(3);
  endtask

  // random legal words for every config register
  task automatic randomize_shadow();
    for (int i = 0; i < rdm_reg_count(); i++) begin
      if (rdm_reg_kind(i) == KIND_CONFIG || rdm_reg_kind(i) == KIND_DIRECT) begin
        string       name;
        logic [31:0] value;
        name = rdm_reg_name(i);
        value = $urandom() & rdm_reg_writable(i);
        if (name == "FRAME_LEN") begin
          value = 32'($urandom_range(rdm_const("UW_LEN_MAX"), rdm_const("UW_LEN_MIN")))
              | (32'($urandom_range(rdm_const("DATA_LEN_MAX"), rdm_const("DATA_LEN_MIN"))) << 16);
        end
        if (name == "FRAME_MODE" && !HAS_APSK) value[1] = 1'b0;
        if (name == "DECIM") value = 32'($urandom_range(rdm_const("DECIM_MAX"), 0));
        if (name == "ICTL_STEP_HI") value = 32'h1;
        wr(16'(rdm_reg_offset(i)), value);
        shadow[name] = value;
      end
    end
    for (int k = 0; k < rdm_coef_count(); k++) begin
      logic [31:0] value;
      value = coef_random(k);
      wr(16'(rdm_coef_offset(k)), value);
      coef_shadow[k] = value;
    end
  endtask

  task automatic commit_request(input bit want_err = 1'b0);
    wr(16'(reg_offset("CTRL")), 32'(rdm_const("CTRL_COMMIT")), want_err);
  endtask

  // commit group of a shadow register, -1 for the two that are not shadowed
  function automatic int group_of(input string name);
    if (name == "EQ_TAP_SEL" || name == "CAP_CTRL") return -1;
    if (name.substr(0, 5) == "FRONT_") return 0;
    if (name == "DECIM") return 1;
    if (name.substr(0, 5) == "DEROT_") return 2;
    if (name.substr(0, 5) == "MFILT_") return 3;
    if (name.substr(0, 3) == "TED_" || name.substr(0, 4) == "ICTL_") return 4;
    if (name.substr(0, 5) == "FRAME_") return 5;
    return 6;
  endfunction

  // strobes in the order of the package struct: front, decim, derot, mfilt, ted, bank, other
  function automatic commit_apply_t group_strobe(input int g);
    return commit_apply_t'(7'b100_0000 >> g);
  endfunction

  // commit request, strobes, status and the groups one at a time
  task automatic test_commit();
    logic [31:0] active[string];
    logic [31:0] active_coef[MFILT_COEFS];
    logic [31:0] data;
    logic        old_bank;
    logic [31:0] old_frame[string];
    logic [31:0] step_lo;
    logic [31:0] step_hi;

    do_reset(3);
    shadow_reset();
    active = shadow;
    active_coef = coef_shadow;
    check_active(active, active_coef);
    check_frame(frame_cfg[0], active, "bank 0 after reset");
    check_frame(frame_cfg[1], active, "bank 1 after reset");
    if (bank !== 1'b0) fail("bank not 0 after reset");

    // every strobe one clock after the request, as out of frame lock
    auto_commit = 1'b1;
    for (int round = 0; round < 3; round++) begin
      randomize_shadow();
      clocks(3);
      check_active(active, active_coef);
      check("eq.tap_sel follows its shadow", 32'(eq_cfg.tap_sel), field(
            "EQ_TAP_SEL.TAP_SEL", shadow["EQ_TAP_SEL"]));
      old_bank = bank;
      old_frame = active;
      step_lo = shadow["ICTL_STEP_LO"];
      step_hi = shadow["ICTL_STEP_HI"];
      commit_request();
      if (commit_req !== 1'b1) fail("no commit request in the cycle after the write");
      if (bank !== old_bank) fail("commit applied on the request edge");
      @(posedge i_clk);
      #1;
      if (commit_req !== 1'b0) fail("commit request longer than one clock");
      if (bank !== old_bank) fail("commit applied before the strobes");
      @(posedge i_clk);
      #1;
      if (bank === old_bank) fail("bank did not flip on the strobe edge");
      active = shadow;
      active_coef = coef_shadow;
      check_active(active, active_coef);
      check_frame(frame_cfg[bank], active, "new bank");
      check_frame(frame_cfg[!bank], old_frame, "old bank");

      // status is the sequencer's, the interrupt is its rise of done
      @(negedge i_clk);
      commit_stat.pending = round != 1;
      commit_stat.in_flight = round != 0;
      commit_stat.done = 1'b0;
      rd(16'(reg_offset("COMMIT_STATUS")), data);
      check("COMMIT_STATUS.PENDING", field("COMMIT_STATUS.PENDING", data), 32'(commit_stat.pending));
      check("COMMIT_STATUS.IN_FLIGHT", field("COMMIT_STATUS.IN_FLIGHT", data), 32'(
            commit_stat.in_flight));
      check("COMMIT_STATUS.DONE", field("COMMIT_STATUS.DONE", data), 32'(commit_stat.done));
      check("COMMIT_STATUS.BANK", field("COMMIT_STATUS.BANK", data), 32'(bank));
      rd(16'(reg_offset("IRQ_STATUS")), data);
      check("COMMIT_DONE without a rise of done", data & rdm_const("IRQ_COMMIT_DONE"), 32'h0);
      @(negedge i_clk);
      commit_stat.done = 1'b1;
      clocks(3);
      rd(16'(reg_offset("IRQ_STATUS")), data);
      if ((data & rdm_const("IRQ_COMMIT_DONE")) == 0) fail("COMMIT_DONE not set by done");
      wr(16'(reg_offset("IRQ_STATUS")), rdm_const("IRQ_MASK"));
      clocks(4);
      rd(16'(reg_offset("IRQ_STATUS")), data);
      check("COMMIT_DONE with done held", data, 32'h0);
      commit_stat = '0;
    end

    // one group per strobe, the others keep their active values
    auto_commit = 1'b0;
    for (int g = 0; g < 7; g++) begin
      randomize_shadow();
      old_bank = bank;
      old_frame = active;
      @(negedge i_clk);
      commit_apply = group_strobe(g);
      @(negedge i_clk);
      commit_apply = '0;
      foreach (shadow[name]) if (group_of(name) == g) active[name] = shadow[name];
      if (g == 3) active_coef = coef_shadow;

      // the step written after the last request waits for the next one
      if (g == 4) begin
        active["ICTL_STEP_LO"] = step_lo;
        active["ICTL_STEP_HI"] = step_hi;
      end
      check_active(active, active_coef);
      if (g == 5) begin
        if (bank === old_bank) fail("bank strobe did not flip the bank");
        check_frame(frame_cfg[bank], active, "bank strobe, new bank");
        check_frame(frame_cfg[!bank], old_frame, "bank strobe, old bank");
      end else begin
        if (bank !== old_bank) fail($sformatf("bank flipped by strobe %0d", g));
        check_frame(frame_cfg[bank], active, "active bank under another strobe");
      end
    end

    // a shadow write that completes on the strobe edge is not copied
    @(negedge i_clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'(reg_offset("FRONT_DC"));
    pwdata = ~shadow["FRONT_DC"];
    pstrb = 4'hF;
    @(negedge i_clk);
    penable = 1'b1;
    commit_apply = group_strobe(0);
    @(posedge i_clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    @(negedge i_clk);
    commit_apply = '0;
    foreach (shadow[name]) if (group_of(name) == 0) active[name] = shadow[name];
    check_front(active);
    shadow["FRONT_DC"] = ~shadow["FRONT_DC"];
    rd_check(16'(reg_offset("FRONT_DC")), shadow["FRONT_DC"], "FRONT_DC written on the strobe edge");
    @(negedge i_clk);
    commit_apply = group_strobe(0);
    @(negedge i_clk);
    commit_apply = '0;
    active["FRONT_DC"] = shadow["FRONT_DC"];
    check_front(active);
    auto_commit = 1'b1;
  endtask

  // counts, saturation, clearing and the interrupt of every counter
  task automatic test_counters();
    logic [31:0] data;
    int          ctrl_addr;
    int          irq_addr;
    int          enable_addr;

    ctrl_addr = reg_offset("CTRL");
    irq_addr = reg_offset("IRQ_STATUS");
    enable_addr = reg_offset("IRQ_ENABLE");
    clear_events();

    for (int j = 0; j < rdm_cnt_count(); j++) begin
      string name;
      int    n;
      int    per_clock;
      int    irq_bits;

      name = rdm_cnt_name(j);
      n = rdm_cnt_index(j);
      irq_bits = rdm_cnt_irq(n);

      wr(16'(ctrl_addr), 32'(rdm_const("CTRL_CNT_CLEAR")));
      wr(16'(enable_addr), 32'h0);
      wr(16'(irq_addr), rdm_const("IRQ_MASK"));

      @(negedge i_clk);
      per_clock = set_event(name, 45);
      clocks(3);
      clear_events();
      clocks(3);

      for (int m = 0; m < rdm_cnt_count(); m++) begin
        rd_check(16'(rdm_cnt_offset(m)), m == n ? 32'(3 * per_clock) : 32'h0,
                 $sformatf("counter %0d after events of %s", m, name));
      end
      rd_check(16'(irq_addr), 32'(irq_bits), {"IRQ_STATUS after ", name});
      if (irq) fail({"irq with no enable after ", name});
      wr(16'(enable_addr), rdm_const("IRQ_MASK"));
      #1;
      if (irq !== (irq_bits != 0)) fail({"irq level after enable, ", name});
      wr(16'(irq_addr), 32'(irq_bits));
      #1;
      if (irq) fail({"irq after w1c, ", name});
      rd_check(16'(irq_addr), 32'h0, {"IRQ_STATUS after w1c, ", name});

      // write with no strobe leaves it, any write clears it
      wr(16'(rdm_cnt_offset(n)), 32'hFFFF_FFFF, 1'b0, 4'b0000);
      rd_check(16'(rdm_cnt_offset(n)), 32'(3 * per_clock), {"counter after no-strobe write ", name});
      wr(16'(rdm_cnt_offset(n)), 32'h1234_5678, 1'b0, 4'b0010);
      rd_check(16'(rdm_cnt_offset(n)), 32'h0, {"counter after clearing write ", name});
    end
    wr(16'(enable_addr), 32'h0);
  endtask

  // events two, one and zero edges before a clearing write completes
  task automatic clear_race(input string name, input bit all_counters, input bit w1c);
    int          n;
    int          offset;
    int          irq_bits;
    logic [31:0] data;
    int          dummy;

    n = -1;
    for (int j = 0; j < rdm_cnt_count(); j++) if (rdm_cnt_name(j) == name) n = rdm_cnt_index(j);
    irq_bits = rdm_cnt_irq(n);
    if (w1c) offset = reg_offset("IRQ_STATUS");
    else if (all_counters) offset = reg_offset("CTRL");
    else offset = rdm_cnt_offset(n);

    for (int early = 0; early < 2; early++) begin
      // prime the counter and the status bit
      @(negedge i_clk);
      dummy = set_event(name, 8);
      @(negedge i_clk);
      clear_events();
      clocks(3);

      @(negedge i_clk);
      dummy = set_event(name, 1);
      @(negedge i_clk);
      if (early == 1) clear_events();
      else dummy = set_event(name, 2);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = 16'(offset);
      pwdata = w1c ? 32'(irq_bits) : all_counters ? 32'(rdm_const("CTRL_CNT_CLEAR")) : 32'h0;
      pstrb = 4'hF;
      @(negedge i_clk);
      if (early == 1) clear_events();
      else dummy = set_event(name, 4);
      penable = 1'b1;
      @(posedge i_clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
      @(negedge i_clk);
      clear_events();
      clocks(3);
      if (w1c) begin
        rd(16'(reg_offset("IRQ_STATUS")), data);
        check($sformatf("IRQ_STATUS after w1c race %s %0d", name, early), data & 32'(irq_bits),
              early == 1 ? 32'h0 : 32'(irq_bits));
        wr(16'(reg_offset("IRQ_STATUS")), rdm_const("IRQ_MASK"));
      end else begin
        rd(16'(rdm_cnt_offset(n)), data);
        check($sformatf("counter after clear race %s %0d", name, early), data,
              early == 1 ? 32'h0 : 32'h6);
      end
    end
    wr(16'(reg_offset("CTRL")), 32'(rdm_const("CTRL_CNT_CLEAR")));
  endtask

  // forcing needs a constant index, so only the two counters below can be preloaded
  logic [31:0] preload_value;

  task automatic preload(input int n, input logic [31:0] value);
    preload_value = value;
    case (n)
      15: begin
        force dut.u_events.u_counters.cnt_r[15] = preload_value;
        #1 release dut.u_events.u_counters.cnt_r[15];
      end
      23: begin
        force dut.u_events.u_counters.cnt_r[23] = preload_value;
        #1 release dut.u_events.u_counters.cnt_r[23];
      end
      default: $fatal(1, "counter %0d cannot be preloaded", n);
    endcase
  endtask

  // saturation: the counter is preloaded near the top through a hierarchical write, because
  // counting 2^32 events takes minutes
  task automatic test_saturation();
    int          n;
    int          per_clock;
    logic [31:0] cnt_max;

    cnt_max = rdm_const("CNT_MAX");
    for (int j = 0; j < rdm_cnt_count(); j++) begin
      string name;
      name = rdm_cnt_name(j);
      if (name != "DEMAP_LLR_SAT" && name != "SYNC_SLIP") continue;
      n = rdm_cnt_index(j);
      @(negedge i_clk);
      preload(n, cnt_max - 32'd70);
      per_clock = set_event(name, 63);
      clocks(5);
      clear_events();
      clocks(3);
      rd_check(16'(rdm_cnt_offset(n)), per_clock == 1 ? cnt_max - 32'd65 : cnt_max,
               {"saturating counter ", name});
      if (per_clock == 1) begin
        @(negedge i_clk);
        preload(n, cnt_max - 32'd2);
        per_clock = set_event(name, 1);
        clocks(6);
        clear_events();
        clocks(3);
        rd_check(16'(rdm_cnt_offset(n)), cnt_max, {"saturating counter ", name});
      end
      wr(16'(rdm_cnt_offset(n)), 32'h0);
      rd_check(16'(rdm_cnt_offset(n)), 32'h0, {"cleared counter ", name});
    end
  endtask

  // status registers against their inputs
  task automatic test_status();
    logic [31:0] data;
    logic [33:0] integ_first;

    for (int round = 0; round < 4; round++) begin
      front_stat = {$urandom(), $urandom(), $urandom()};
      derot_stat = $urandom();
      mfilt_stat = 16'($urandom());
      ted_stat = {$urandom(), $urandom(), $urandom()};
      sync_stat.state = sync_state_e'($urandom_range(2, 0));
      sync_stat.lock = 1'b0;
      sync_stat.last_header = 12'($urandom());
      sync_stat.frame_id = 4'($urandom());
      carrier_stat = $urandom();
      demap_stat = {$urandom(), $urandom(), $urandom()};
      obuf_stat = 10'($urandom());
      soft_stat = 10'($urandom());

      rd(16'(reg_offset("LOCK")), data);
      check("LOCK.TIMING_LOCK", field("LOCK.TIMING_LOCK", data), 32'(ted_stat.lock));
      check("LOCK.FRAME_LOCK", field("LOCK.FRAME_LOCK", data), 32'(sync_stat.lock));
      check("LOCK.SYNC_STATE", field("LOCK.SYNC_STATE", data), 32'(sync_stat.state));
      check("LOCK.FRAME_ID", field("LOCK.FRAME_ID", data), 32'(sync_stat.frame_id));
      rd(16'(reg_offset("SYNC_HEADER")), data);
      check("SYNC_HEADER", field("SYNC_HEADER.LAST_HEADER", data), 32'(sync_stat.last_header));
      rd(16'(reg_offset("FRONT_DC_EST")), data);
      check("DC_RE", field("FRONT_DC_EST.DC_RE", data), 32'($unsigned(front_stat.dc_re)));
      check("DC_IM", field("FRONT_DC_EST.DC_IM", data), 32'($unsigned(front_stat.dc_im)));
      rd(16'(reg_offset("FRONT_IQ_EST")), data);
      check("IQ_GAIN", field("FRONT_IQ_EST.IQ_GAIN", data), 32'($unsigned(front_stat.iq_gain)));
      check("IQ_PHASE", field("FRONT_IQ_EST.IQ_PHASE", data), 32'($unsigned(front_stat.iq_phase)));
      rd(16'(reg_offset("FRONT_AGC_EST")), data);
      check("AGC_GAIN", field("FRONT_AGC_EST.AGC_GAIN", data), 32'(front_stat.agc_gain));
      rd(16'(reg_offset("DEROT_FREQ_EST")), data);
      check("DEROT_FREQ_EST", data, $unsigned(derot_stat.freq));
      rd(16'(reg_offset("MFILT_GAIN_EST")), data);
      check("MFILT_GAIN_EST", field("MFILT_GAIN_EST.GAIN", data), 32'(mfilt_stat.gain));
      rd(16'(reg_offset("TED_METRIC")), data);
      check("TED_METRIC", field("TED_METRIC.METRIC", data), 32'($unsigned(ted_stat.lock_metric)));
      rd(16'(reg_offset("CARRIER_EST")), data);
      check("CARRIER_EST.PHASE", field("CARRIER_EST.PHASE", data), 32'($unsigned(carrier_stat.phase)));
      check("CARRIER_EST.AMP", field("CARRIER_EST.AMP", data), 32'(carrier_stat.amp));
      rd(16'(reg_offset("MER_SIG")), data);
      check("MER_SIG", data, demap_stat.mer_sig);
      rd(16'(reg_offset("MER_ERR")), data);
      check("MER_ERR", data, demap_stat.mer_err);
      rd(16'(reg_offset("NVAR_EST")), data);
      check("NVAR_EST", field("NVAR_EST.NVAR", data), 32'(demap_stat.nvar));
      rd(16'(reg_offset("OBUF_LEVEL")), data);
      check("LLR_LEVEL", field("OBUF_LEVEL.LLR_LEVEL", data), 32'(obuf_stat.level));
      check("SOFT_LEVEL", field("OBUF_LEVEL.SOFT_LEVEL", data), 32'(soft_stat.level));

      fll_stat = {$urandom(), $urandom()};
      track_stat = {$urandom(), $urandom()};
      eq_stat = {$urandom(), $urandom()};
      rd(16'(reg_offset("FLL_FREQ_EST")), data);
      check("FLL_FREQ_EST", field("FLL_FREQ_EST.FREQ", data), $unsigned(fll_stat.freq));
      rd(16'(reg_offset("FLL_STATE")), data);
      check("FLL_STATE.TRACKING", field("FLL_STATE.TRACKING", data), 32'(fll_stat.tracking));
      check("FLL_STATE.INTERP_EN", field("FLL_STATE.INTERP_EN", data), 32'(fll_stat.interp_en));
      check("FLL_STATE.RESIDUAL", field("FLL_STATE.RESIDUAL", data), 32'($unsigned(
            fll_stat.residual)));
      check("FLL_STATE unused bits", data & 32'h0000_FFFC, 32'h0);
      rd(16'(reg_offset("TRACK_EST")), data);
      check("TRACK_EST.PHASE", field("TRACK_EST.PHASE", data), 32'($unsigned(track_stat.phase)));
      check("TRACK_EST.FREQ", field("TRACK_EST.FREQ", data), 32'($unsigned(track_stat.freq)));
      rd(16'(reg_offset("TRACK_UW_ERR")), data);
      check("TRACK_UW_ERR", data, 32'($unsigned(track_stat.uw_error)));
      rd(16'(reg_offset("EQ_STATE")), data);
      check("EQ_STATE.DD", field("EQ_STATE.DD", data), 32'(eq_stat.dd));
      check("EQ_STATE.ADAPTING", field("EQ_STATE.ADAPTING", data), 32'(eq_stat.adapting));
      check("EQ_STATE.FROZEN", field("EQ_STATE.FROZEN", data), 32'(eq_stat.frozen));
      check("EQ_STATE unused bits", data & 32'hFFFF_FFF8, 32'h0);
      rd(16'(reg_offset("EQ_TAP")), data);
      check("EQ_TAP.TAP_RE", field("EQ_TAP.TAP_RE", data), 32'($unsigned(eq_stat.tap.re)));
      check("EQ_TAP.TAP_IM", field("EQ_TAP.TAP_IM", data), 32'($unsigned(eq_stat.tap.im)));

      // the high word is the snapshot taken with the low word
      integ_first = ted_stat.integ;
      rd(16'(reg_offset("TED_INTEG_LO")), data);
      check("TED_INTEG_LO", data, integ_first[31:0]);
      ted_stat.integ = ~integ_first;
      rd(16'(reg_offset("TED_INTEG_HI")), data);
      check("TED_INTEG_HI", data, {{30{integ_first[33]}}, integ_first[33:32]});
    end
    clear_inputs();
  endtask

  // reset in mid-traffic brings every register back
  task automatic test_mid_reset();
    randomize_shadow();
    commit_request();
    @(negedge i_clk);
    front_evt.dc_sat = 6'd9;
    sync_evt.hdr_fail = 1'b1;
    clocks(4);
    wr(16'(reg_offset("IRQ_ENABLE")), rdm_const("IRQ_MASK"));
    if (!irq) fail("irq not raised before the reset");
    rst_n = 1'b0;
    #1;
    if (pready) fail("pready high in the first reset cycle");
    clocks(3);
    clear_events();
    @(negedge i_clk);
    rst_n = 1'b1;
    #1;
    if (irq) fail("irq after reset");
    if (bank !== 1'b0) fail("bank not 0 after reset");
    shadow_reset();
    check_active(shadow, coef_shadow);
    check_frame(frame_cfg[0], shadow, "bank 0 after mid-traffic reset");
    check_frame(frame_cfg[1], shadow, "bank 1 after mid-traffic reset");
    check_reset_values();
  endtask

  // capture: words fed from a free-running driver while the bus reads status and data
  sym_t [WORD_SYMS-1:0] fed_words[$];
  int                   fed;
  bit                   feeding;
  int                   feed_gap;
  int                   sof_at;
  int                   sof_lane_fed;

  task automatic feed_words();
    while (feeding) begin
      @(negedge i_clk);
      if (!feeding) break;
      if (feed_gap > 0 && $urandom_range(feed_gap, 0) != 0) begin
        cap_valid = 1'b0;
      end else begin
        sym_t [WORD_SYMS-1:0] word;
        for (int s = 0; s < WORD_SYMS; s++) word[s] = {16'($urandom()), 16'($urandom())};
        cap_valid = 1'b1;
        cap_syms = word;
        cap_tags = '0;
        if (fed == sof_at) begin
          cap_tags[sof_lane_fed].sof = 1'b1;
          cap_tags[WORD_SYMS-1].sof = 1'b1;
        end
        fed_words.push_back(word);
        fed++;
      end
    end
    @(negedge i_clk);
    cap_valid = 1'b0;
  endtask

  task automatic cap_status_check(input bit filling, input bit available, input bit waiting,
                                  input int rows, input int lane, input string what);
    logic [31:0] data;
    rd(16'(rdm_const("CAP_STATUS")), data);
    check({what, ": FILLING"}, field("CAP_STATUS.FILLING", data), 32'(filling));
    check({what, ": AVAILABLE"}, field("CAP_STATUS.AVAILABLE", data), 32'(available));
    check({what, ": WAITING"}, field("CAP_STATUS.WAITING", data), 32'(waiting));
    if (rows >= 0) check({what, ": ROWS"}, field("CAP_STATUS.ROWS", data), 32'(rows));
    check({what, ": SOF_LANE"}, field("CAP_STATUS.SOF_LANE", data), 32'(lane));
  endtask

  task automatic wait_capture_done(input string what);
    logic [31:0] data;
    int          polls;
    polls = 0;
    do begin
      logic err;
      int   waits;
      logic [31:0] window;
      // the window read comes first, so a capture still filling after it was refused it
      apb(1'b0, 16'(rdm_const("CAP_DATA_FIRST") + 4 * $urandom_range(4095, 0)), 32'h0, 4'h0,
          window, err, waits);
      rd(16'(rdm_const("CAP_STATUS")), data);
      if (field("CAP_STATUS.AVAILABLE", data) == 0) begin
        if (err !== 1'b1 || waits != 0 || window !== 32'h0)
          fail($sformatf("%s: window read while filling, err %b waits %0d", what, err, waits));
      end
      polls++;
      if (polls > 4000) begin
        fail({what, ": capture never done"});
        break;
      end
    end while (field("CAP_STATUS.AVAILABLE", data) == 0);
  endtask

  task automatic check_capture_data(input int first, input int reads, input string what);
    logic [31:0] data;
    for (int j = 0; j < reads; j++) begin
      int n;
      n = reads >= 4096 ? j : j < 16 ? j : j < 32 ? 4096 - 32 + j : $urandom_range(4095, 0);
      rd(16'(rdm_const("CAP_DATA_FIRST") + 4 * n), data, 1'b0, 1);
      check($sformatf("%s: symbol %0d", what, n), data, fed_words[first+n/WORD_SYMS][n%WORD_SYMS]);
      check($sformatf("%s: I of symbol %0d", what, n), field("CAP_DATA.I", data), 32'(
            $unsigned(fed_words[first+n/WORD_SYMS][n%WORD_SYMS].re)));
    end
  endtask

  task automatic test_capture();
    int          ctrl;
    int          first;
    logic [31:0] data;

    ctrl = rdm_const("CAP_CTRL");
    wr(16'(reg_offset("IRQ_STATUS")), rdm_const("IRQ_MASK"));
    wr(16'(reg_offset("IRQ_ENABLE")), rdm_const("IRQ_CAPTURE_DONE"));
    cap_status_check(0, 0, 0, 0, 0, "idle");
    rd(16'(rdm_const("CAP_DATA_FIRST")), data, 1'b1, 0);

    // armed at once, with gaps in the input
    fed_words.delete();
    fed = 0;
    sof_at = -1;
    feed_gap = 2;
    feeding = 1'b1;
    fork
      feed_words();
      begin
        clocks(7);
        wr(16'(ctrl), rdm_const("CAP_ARM"));
        first = fed;
        cap_status_check(1, 0, 0, -1, 0, "filling at once");
        wait_capture_done("at once");
        if (!irq) fail("capture done raises no interrupt");
        clocks(20);
        feeding = 1'b0;
      end
    join
    cap_status_check(0, 1, 0, 0, 0, "done at once");
    check_capture_data(first, 4096, "at once");
    rd(16'(reg_offset("IRQ_STATUS")), data);
    check("IRQ_STATUS after capture", data, rdm_const("IRQ_CAPTURE_DONE"));
    wr(16'(reg_offset("IRQ_STATUS")), rdm_const("IRQ_CAPTURE_DONE"));
    if (irq) fail("irq after clearing CAPTURE_DONE");

    // armed at a frame start, continuous input
    fed_words.delete();
    fed = 0;
    sof_at = 40;
    sof_lane_fed = 3;
    feed_gap = 0;
    feeding = 1'b1;
    fork
      feed_words();
      begin
        clocks(2);
        wr(16'(ctrl), rdm_const("CAP_ARM") | rdm_const("CAP_AT_FRAME"));
        rd_check(16'(ctrl), rdm_const("CAP_AT_FRAME"), "CAP_CTRL reads AT_FRAME only");
        cap_status_check(1, 0, 1, 0, 0, "waiting for a frame");
        rd(16'(rdm_const("CAP_DATA_LAST")), data, 1'b1, 0);
        wait_capture_done("at frame");
        feeding = 1'b0;
      end
    join
    cap_status_check(0, 1, 0, 0, sof_lane_fed, "done at frame");
    check_capture_data(sof_at, 48, "at frame");

    // rearming discards the capture, a write with ARM clear does not arm
    wr(16'(ctrl), 32'h0);
    cap_status_check(0, 1, 0, 0, sof_lane_fed, "write without ARM");
    wr(16'(ctrl), rdm_const("CAP_ARM") | rdm_const("CAP_AT_FRAME"), 1'b0, 4'b0000);
    cap_status_check(0, 1, 0, 0, sof_lane_fed, "ARM without strobe");
    wr(16'(ctrl), rdm_const("CAP_ARM"));
    cap_status_check(1, 0, 0, 0, 0, "rearmed");
    rd(16'(rdm_const("CAP_DATA_FIRST")), data, 1'b1, 0);

    // reset in mid-capture leaves it idle, and an access follows in the first cycle
    fed_words.delete();
    fed = 0;
    sof_at = -1;
    feed_gap = 1;
    feeding = 1'b1;
    fork
      feed_words();
      begin
        clocks(100);
        cap_status_check(1, 0, 0, -1, 0, "before the reset");
        @(negedge i_clk);
        rst_n = 1'b0;
        clocks(2);
        rst_n = 1'b1;
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = 16'(rdm_const("CAP_STATUS"));
        @(negedge i_clk);
        penable = 1'b1;
        #1;
        if (!pready) fail("first access after reset waits");
        check("CAP_STATUS in the first access after reset", prdata, 32'h0);
        @(posedge i_clk);
        #1;
        psel = 1'b0;
        penable = 1'b0;
        clocks(600);
        cap_status_check(0, 0, 0, 0, 0, "after a reset in mid-capture");
        rd(16'(rdm_const("CAP_DATA_FIRST")), data, 1'b1, 0);
        feeding = 1'b0;
      end
    join
    shadow_reset();
    auto_commit = 1'b1;
  endtask

  // the tap select reaches the equalizer without a commit
  task automatic test_tap_sel();
    auto_commit = 1'b0;
    for (int t = 0; t < 16; t += 5) begin
      wr(16'(reg_offset("EQ_TAP_SEL")), 32'(t));
      check("eq.tap_sel after its write", 32'(eq_cfg.tap_sel), 32'(t));
    end
    wr(16'(reg_offset("EQ_TAP_SEL")), 32'h0);
    auto_commit = 1'b1;
  endtask

  initial begin
    errors = 0;
    o_done = 1'b0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    clear_inputs();
    auto_commit = 1'b1;
    feeding = 1'b0;
    wait (i_start);
    $display("%s: reset", BUILD);
    test_reset();
    $display("%s: reset values", BUILD);
    check_reset_values();
    $display("%s: access types", BUILD);
    test_access();
    $display("%s: errors", BUILD);
    test_errors();
    $display("%s: coefficient ranges", BUILD);
    test_coef_range();
    $display("%s: commit", BUILD);
    test_commit();
    $display("%s: counters and interrupt", BUILD);
    test_counters();
    clear_race("DEMAP_LLR_SAT", 1'b0, 1'b0);
    clear_race("FRONT_AGC_SAT", 1'b1, 1'b0);
    clear_race("SYNC_HDR_FAIL", 1'b0, 1'b1);
    test_saturation();
    $display("%s: status", BUILD);
    test_status();
    $display("%s: capture", BUILD);
    test_capture();
    test_tap_sel();
    $display("%s: reset in mid-traffic", BUILD);
    test_mid_reset();
    $display("%s: done, %0d errors", BUILD, errors);
    o_done = 1'b1;
  end
