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
          if (rdm_reg_kind(i) != KIND_STATUS) rd_check(addr, reset_value, {name, " after RO write"});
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
        16'h0018, 16'h00FC, 16'h013C, 16'h01FC, 16'h0210, 16'h022C, 16'h0230, 16'h0250,
        16'h0274, 16'h0288, 16'h02FC, 16'h0364, 16'h0388, 16'h03B0, 16'h03C4, 16'h03E8,
        16'h0408, 16'h0428, 16'h0448, 16'h0508, 16'h0FFC, 16'h107C, 16'h2000, 16'h7FFC,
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
        clocks(2);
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

  // random legal words for every config register
  task automatic randomize_shadow();
    for (int i = 0; i < rdm_reg_count(); i++) begin
      if (rdm_reg_kind(i) == KIND_CONFIG || rdm_reg_kind(i) == KIND_STORAGE) begin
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
      value = $urandom() & 32'h0000_FFFF;
      wr(16'(rdm_coef_offset(k)), value);
      coef_shadow[k] = value;
    end
  endtask

  task automatic commit_request(input bit want_err = 1'b0);
    wr(16'(reg_offset("CTRL")), 32'(rdm_const("CTRL_COMMIT")), want_err);
  endtask

  // commit out of lock and in lock, bank flip
  task automatic test_commit();
    logic [31:0] active[string];
    logic [31:0] active_coef[MFILT_COEFS];
    logic [31:0] data;
    logic        old_bank;
    logic [31:0] old_frame[string];

    do_reset(3);
    shadow_reset();
    active = shadow;
    active_coef = coef_shadow;
    check_active(active, active_coef);
    check_frame(frame_cfg[0], active, "bank 0 after reset");
    check_frame(frame_cfg[1], active, "bank 1 after reset");
    if (bank !== 1'b0) fail("bank not 0 after reset");

    for (int round = 0; round < 3; round++) begin
      randomize_shadow();
      clocks(3);
      check_active(active, active_coef);

      // out of lock the commit applies one clock after the write
      old_bank = bank;
      old_frame = active;
      sync_stat.lock = 1'b0;
      commit_request();
      if (bank !== old_bank) fail("commit applied on the request edge");
      @(posedge i_clk);
      #1;
      if (bank === old_bank) fail("bank did not flip one clock after the request");
      active = shadow;
      active_coef = coef_shadow;
      check_active(active, active_coef);
      check_frame(frame_cfg[bank], active, "new bank");
      check_frame(frame_cfg[!bank], old_frame, "old bank");
      rd(16'(reg_offset("COMMIT_STATUS")), data);
      check("COMMIT_STATUS.PENDING", field("COMMIT_STATUS.PENDING", data), 0);
      check("COMMIT_STATUS.DONE", field("COMMIT_STATUS.DONE", data), 1);
      check("COMMIT_STATUS.BANK", field("COMMIT_STATUS.BANK", data), 32'(bank));
      rd(16'(reg_offset("IRQ_STATUS")), data);
      if ((data & rdm_const("IRQ_COMMIT_DONE")) == 0) fail("COMMIT_DONE not set");
      wr(16'(reg_offset("IRQ_STATUS")), rdm_const("IRQ_MASK"));
    end

    // in lock the commit waits, writes while pending join it
    sync_stat.lock = 1'b1;
    randomize_shadow();
    old_bank = bank;
    old_frame = active;
    commit_request();
    clocks(40);
    rd(16'(reg_offset("COMMIT_STATUS")), data);
    check("COMMIT_STATUS.PENDING in lock", field("COMMIT_STATUS.PENDING", data), 1);
    check("COMMIT_STATUS.DONE in lock", field("COMMIT_STATUS.DONE", data), 0);
    check_active(active, active_coef);
    if (bank !== old_bank) fail("bank flipped in lock");
    wr(16'(reg_offset("FRONT_DC")), 32'hCAFE_F00D);
    shadow["FRONT_DC"] = 32'hCAFE_F00D;
    commit_request();
    clocks(5);
    check_active(active, active_coef);
    @(negedge i_clk);
    sync_stat.lock = 1'b0;
    #1;
    if (bank !== old_bank) fail("bank flipped before the edge after lock fell");
    @(posedge i_clk);
    #1;
    if (bank === old_bank) fail("bank did not flip on the edge after lock fell");
    active = shadow;
    active_coef = coef_shadow;
    check_active(active, active_coef);
    check_frame(frame_cfg[bank], active, "new bank after lock");
    check_frame(frame_cfg[!bank], old_frame, "old bank after lock");
    rd(16'(reg_offset("COMMIT_STATUS")), data);
    check("COMMIT_STATUS after lock", data & 32'h3, 32'h2);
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
        force dut.u_counters.cnt_r[15] = preload_value;
        #1 release dut.u_counters.cnt_r[15];
      end
      23: begin
        force dut.u_counters.cnt_r[23] = preload_value;
        #1 release dut.u_counters.cnt_r[23];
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
    wait (i_start);
    $display("%s: reset", BUILD);
    test_reset();
    $display("%s: reset values", BUILD);
    check_reset_values();
    $display("%s: access types", BUILD);
    test_access();
    $display("%s: errors", BUILD);
    test_errors();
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
    $display("%s: reset in mid-traffic", BUILD);
    test_mid_reset();
    $display("%s: done, %0d errors", BUILD, errors);
    o_done = 1'b1;
  end
