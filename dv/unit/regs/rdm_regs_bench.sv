`timescale 1ns / 1ps

module rdm_regs_bench
  import rdm_pkg::*;
  import rdm_regs_map_pkg::*;
#(
    parameter bit GATEWAY = 1'b1
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int LANES = GATEWAY ? GW_LANES : TM_LANES;
  localparam bit HAS_EQ = GATEWAY ? GW_HAS_EQ : TM_HAS_EQ;
  localparam bit HAS_APSK = GATEWAY ? GW_HAS_APSK : TM_HAS_APSK;
  localparam bit HAS_SOFT = GATEWAY ? GW_HAS_SOFT : TM_HAS_SOFT;
  localparam string BUILD = GATEWAY ? "gateway" : "telemetry";

  logic                           rst_n;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic          [APB_ADDR_W-1:0] paddr;
  logic          [APB_DATA_W-1:0] pwdata;
  logic          [           3:0] pstrb;
  logic          [APB_DATA_W-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;

  front_cfg_t                     front_cfg;
  decim_cfg_t                     decim_cfg;
  fll_cfg_t                       fll_cfg;
  track_cfg_t                     track_cfg;
  eq_cfg_t                        eq_cfg;
  logic                           commit_req;
  logic          [    STEP_W-1:0] shadow_step;
  logic          [    STEP_W-1:0] commit_step;
  commit_apply_t                  commit_apply;
  commit_stat_t                   commit_stat;
  decim_evt_t                     decim_evt;
  fll_stat_t                      fll_stat;
  fll_evt_t                       fll_evt;
  track_stat_t                    track_stat;
  track_evt_t                     track_evt;
  eq_stat_t                       eq_stat;
  eq_evt_t                        eq_evt;
  dropout_t                       dropout;
  logic                           cap_valid;
  sym_t          [ WORD_SYMS-1:0] cap_syms;
  sym_tag_t      [ WORD_SYMS-1:0] cap_tags;
  derot_cfg_t                     derot_cfg;
  mfilt_cfg_t                     mfilt_cfg;
  ictl_cfg_t                      ictl_cfg;
  ted_cfg_t                       ted_cfg;
  sync_cfg_t                      sync_cfg;
  frame_cfg_t    [           1:0] frame_cfg;
  logic                           bank;
  carrier_cfg_t                   carrier_cfg;
  demap_cfg_t                     demap_cfg;

  front_stat_t                    front_stat;
  front_evt_t                     front_evt;
  derot_stat_t                    derot_stat;
  derot_evt_t                     derot_evt;
  mfilt_stat_t                    mfilt_stat;
  mfilt_evt_t                     mfilt_evt;
  ictl_evt_t                      ictl_evt;
  ted_stat_t                      ted_stat;
  ted_evt_t                       ted_evt;
  sync_stat_t                     sync_stat;
  sync_evt_t                      sync_evt;
  carrier_stat_t                  carrier_stat;
  carrier_evt_t                   carrier_evt;
  demap_stat_t                    demap_stat;
  demap_evt_t                     demap_evt;
  obuf_stat_t                     obuf_stat;
  obuf_evt_t                      obuf_evt;
  obuf_stat_t                     soft_stat;
  obuf_evt_t                      soft_evt;

  rdm_regs #(
      .LANES   (LANES),
      .HAS_EQ  (HAS_EQ),
      .HAS_APSK(HAS_APSK),
      .HAS_SOFT(HAS_SOFT)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (3'b000),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .o_commit_req  (commit_req),
      .o_shadow_step (shadow_step),
      .i_commit_apply(commit_apply),
      .i_commit_step (commit_step),
      .i_commit_stat (commit_stat),
      .o_front_cfg   (front_cfg),
      .o_decim_cfg   (decim_cfg),
      .o_derot_cfg   (derot_cfg),
      .o_mfilt_cfg   (mfilt_cfg),
      .o_ictl_cfg    (ictl_cfg),
      .o_ted_cfg     (ted_cfg),
      .o_sync_cfg    (sync_cfg),
      .o_frame_cfg   (frame_cfg),
      .o_bank        (bank),
      .o_carrier_cfg (carrier_cfg),
      .o_fll_cfg     (fll_cfg),
      .o_track_cfg   (track_cfg),
      .o_eq_cfg      (eq_cfg),
      .o_demap_cfg   (demap_cfg),
      .i_front_stat  (front_stat),
      .i_front_evt   (front_evt),
      .i_decim_evt   (decim_evt),
      .i_derot_stat  (derot_stat),
      .i_derot_evt   (derot_evt),
      .i_mfilt_stat  (mfilt_stat),
      .i_mfilt_evt   (mfilt_evt),
      .i_ictl_evt    (ictl_evt),
      .i_ted_stat    (ted_stat),
      .i_ted_evt     (ted_evt),
      .i_sync_stat   (sync_stat),
      .i_sync_evt    (sync_evt),
      .i_carrier_stat(carrier_stat),
      .i_carrier_evt (carrier_evt),
      .i_fll_stat    (fll_stat),
      .i_fll_evt     (fll_evt),
      .i_track_stat  (track_stat),
      .i_track_evt   (track_evt),
      .i_eq_stat     (eq_stat),
      .i_eq_evt      (eq_evt),
      .i_demap_stat  (demap_stat),
      .i_demap_evt   (demap_evt),
      .i_obuf_stat   (obuf_stat),
      .i_obuf_evt    (obuf_evt),
      .i_soft_stat   (soft_stat),
      .i_soft_evt    (soft_evt),
      .i_dropout     (dropout),
      .i_cap_valid   (cap_valid),
      .i_cap_syms    (cap_syms),
      .i_cap_tags    (cap_tags)
  );

  // commit sequencer stand-in: out of frame lock every strobe one clock after the request,
  // as the sequencer does; the group tests drive the strobes themselves
  bit auto_commit;

  always @(posedge i_clk) begin
    if (auto_commit) begin
      commit_apply <= commit_req ? '1 : '0;
    end
  end

  // the sequencer latches the shadow step in the clock a commit starts
  always @(posedge i_clk) begin
    if (commit_req) begin
      commit_step <= shadow_step;
    end
  end

  int errors;
  assign o_errors = errors;

  // pready never high in reset
  always @(negedge i_clk) begin
    #1;
    if (!rst_n && pready) begin
      $error("%s: pready high in reset", BUILD);
      errors++;
    end
  end

  task automatic fail(input string msg);
    $error("%s: %s", BUILD, msg);
    errors++;
  endtask

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, want));
  endtask

  // apb driver: signals change on the falling edge, a transfer ends on the rising edge
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     output int waits);
    @(negedge i_clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    @(negedge i_clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      waits++;
      @(negedge i_clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge i_clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit want_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    int          waits;
    apb(1'b1, addr, data, strb, rdata, err, waits);
    if (err !== want_err)
      fail($sformatf("write 0x%04h = 0x%08h: pslverr %b, expected %b", addr, data, err, want_err));
    if (waits != 0) fail($sformatf("write 0x%04h: %0d wait states", addr, waits));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit want_err = 1'b0,
                   input int want_waits = 0);
    logic err;
    int   waits;
    apb(1'b0, addr, 32'h0, 4'h0, data, err, waits);
    if (err !== want_err)
      fail($sformatf("read 0x%04h: pslverr %b, expected %b", addr, err, want_err));
    if (want_err && data !== 32'h0)
      fail($sformatf("read 0x%04h: data 0x%08h with pslverr", addr, data));
    if (waits != want_waits)
      fail($sformatf("read 0x%04h: %0d wait states, expected %0d", addr, waits, want_waits));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(what, data, want);
  endtask

  function automatic int field(input string name, input logic [31:0] word);
    int ok;
    int value;
    value = rdm_field(name, word, ok);
    if (ok == 0) $fatal(1, "unknown header field %s", name);
    return value;
  endfunction

  function automatic int reg_offset(input string name);
    int i;
    i = rdm_reg_find(name);
    if (i < 0) $fatal(1, "unknown header register %s", name);
    return rdm_reg_offset(i);
  endfunction

  task automatic clocks(input int n);
    repeat (n) @(negedge i_clk);
  endtask

  // inputs
  task automatic clear_inputs();
    front_stat = '0;
    front_evt = '0;
    decim_evt = '0;
    fll_stat = '0;
    fll_evt = '0;
    track_stat = '0;
    track_evt = '0;
    eq_stat = '0;
    eq_evt = '0;
    dropout = '0;
    commit_stat = '0;
    commit_apply = '0;
    cap_valid = 1'b0;
    cap_syms = '0;
    cap_tags = '0;
    derot_stat = '0;
    derot_evt = '0;
    mfilt_stat = '0;
    mfilt_evt = '0;
    ictl_evt = '0;
    ted_stat = '0;
    ted_evt = '0;
    sync_stat = '0;
    sync_evt = '0;
    carrier_stat = '0;
    carrier_evt = '0;
    demap_stat = '0;
    demap_evt = '0;
    obuf_stat = '0;
    obuf_evt = '0;
    soft_stat = '0;
    soft_evt = '0;
  endtask

  task automatic clear_events();
    front_evt = '0;
    decim_evt = '0;
    fll_evt = '0;
    track_evt = '0;
    eq_evt = '0;
    dropout = '0;
    derot_evt = '0;
    mfilt_evt = '0;
    ictl_evt = '0;
    ted_evt = '0;
    sync_evt = '0;
    carrier_evt = '0;
    demap_evt = '0;
    obuf_evt = '0;
    soft_evt = '0;
  endtask

  // drive the event field of a counter named in the header; returns the count per clock
  function automatic int set_event(input string name, input int value);
    case (name)
      "FRONT_DC_SAT": begin
        front_evt.dc_sat = EVT_W'(value);
        return value;
      end
      "FRONT_IQ_SAT": begin
        front_evt.iq_sat = EVT_W'(value);
        return value;
      end
      "FRONT_AGC_SAT": begin
        front_evt.agc_sat = EVT_W'(value);
        return value;
      end
      "FRONT_LOOP_SAT": begin
        front_evt.loop_sat = value != 0;
        return value != 0;
      end
      "DEROT_FREQ_SAT": begin
        derot_evt.freq_sat = value != 0;
        return value != 0;
      end
      "DEROT_MULT_SAT": begin
        derot_evt.mult_sat = EVT_W'(value);
        return value;
      end
      "MFILT_OUT_SAT": begin
        mfilt_evt.out_sat = EVT_W'(value);
        return value;
      end
      "MFILT_GAIN_SAT": begin
        mfilt_evt.gain_sat = EVT_W'(value);
        return value;
      end
      "MFILT_LOOP_SAT": begin
        mfilt_evt.loop_sat = value != 0;
        return value != 0;
      end
      "ICTL_CLAMP": begin
        ictl_evt.clamp = value != 0;
        return value != 0;
      end
      "TED_INT_SAT": begin
        ted_evt.int_sat = value != 0;
        return value != 0;
      end
      "TED_LOCK_GAIN": begin
        ted_evt.lock_gain = value != 0;
        return value != 0;
      end
      "TED_LOCK_LOSS": begin
        ted_evt.lock_loss = value != 0;
        return value != 0;
      end
      "SYNC_FRAME_OK": begin
        sync_evt.frame_ok = value != 0;
        return value != 0;
      end
      "SYNC_UW_MISS": begin
        sync_evt.uw_miss = value != 0;
        return value != 0;
      end
      "SYNC_SLIP": begin
        sync_evt.slip = value != 0;
        return value != 0;
      end
      "SYNC_SLIP_DROP": begin
        sync_evt.slip_drop = value != 0;
        return value != 0;
      end
      "SYNC_HDR_FAIL": begin
        sync_evt.hdr_fail = value != 0;
        return value != 0;
      end
      "SYNC_HDR_MISM": begin
        sync_evt.hdr_mismatch = value != 0;
        return value != 0;
      end
      "SYNC_LOCK_GAIN": begin
        sync_evt.lock_gain = value != 0;
        return value != 0;
      end
      "SYNC_LOCK_LOSS": begin
        sync_evt.lock_loss = value != 0;
        return value != 0;
      end
      "SYNC_CUT": begin
        sync_evt.cut = value != 0;
        return value != 0;
      end
      "CARRIER_ROT_SAT": begin
        carrier_evt.rot_sat = EVT_W'(value);
        return value;
      end
      "CARRIER_REF_MISS": begin
        carrier_evt.ref_miss = value != 0;
        return value != 0;
      end
      "CARRIER_ZERO_REF": begin
        carrier_evt.zero_ref = value != 0;
        return value != 0;
      end
      "DEMAP_LLR_SAT": begin
        demap_evt.llr_sat = EVT_W'(value);
        return value;
      end
      "DEMAP_MER_DONE": begin
        demap_evt.mer_done = value != 0;
        return value != 0;
      end
      "OBUF_FRAME_OUT": begin
        obuf_evt.frame_out = value != 0;
        return value != 0;
      end
      "OBUF_FRAME_DROP": begin
        obuf_evt.frame_drop = value != 0;
        return value != 0;
      end
      "OBUF_FRAME_ABORT": begin
        obuf_evt.frame_abort = value != 0;
        return value != 0;
      end
      "SOFT_FRAME_OUT": begin
        soft_evt.frame_out = value != 0;
        return value != 0;
      end
      "SOFT_FRAME_DROP": begin
        soft_evt.frame_drop = value != 0;
        return value != 0;
      end
      "SOFT_FRAME_ABORT": begin
        soft_evt.frame_abort = value != 0;
        return value != 0;
      end
      "DECIM_SAT": begin
        decim_evt.sat = EVT_W'(value);
        return value;
      end
      "FLL_FREQ_SAT": begin
        fll_evt.freq_sat = value != 0;
        return value != 0;
      end
      "FLL_EST_SAT": begin
        fll_evt.est_sat = value != 0;
        return value != 0;
      end
      "FLL_STAGE": begin
        fll_evt.stage_change = value != 0;
        return value != 0;
      end
      "TRACK_SLIP": begin
        track_evt.slip = value != 0;
        return value != 0;
      end
      "TRACK_SLIP_ABORT": begin
        track_evt.slip_abort = value != 0;
        return value != 0;
      end
      "TRACK_INT_SAT": begin
        track_evt.int_sat = value != 0;
        return value != 0;
      end
      "EQ_RESTART": begin
        eq_evt.restart = value != 0;
        return value != 0;
      end
      "EQ_UW_RESTART": begin
        eq_evt.uw_restart = value != 0;
        return value != 0;
      end
      "EQ_TAP_SAT": begin
        eq_evt.tap_sat = EVT_W'(value);
        return value;
      end
      "EQ_ACC_SAT": begin
        eq_evt.acc_sat = EVT_W'(value);
        return value;
      end
      "DEMAP_NVAR_SAT": begin
        demap_evt.nvar_sat = value != 0;
        return value != 0;
      end
      "DROPOUT": begin
        dropout.start = value != 0;
        return value != 0;
      end
      default: $fatal(1, "no event input for counter %s", name);
    endcase
    return 0;
  endfunction

  // expected shadow words, by register name
  logic [31:0] shadow[string];
  logic [31:0] coef_shadow[MFILT_COEFS];

  task automatic shadow_reset();
    for (int i = 0; i < rdm_reg_count(); i++) begin
      if (rdm_reg_kind(i) == KIND_CONFIG || rdm_reg_kind(i) == KIND_DIRECT) begin
        shadow[rdm_reg_name(i)] = rdm_reg_reset(i, int'(GATEWAY));
      end
    end
    for (int k = 0; k < rdm_coef_count(); k++) coef_shadow[k] = rdm_coef_reset(k);
  endtask

  // expected active outputs from a set of words, field by field from the header
  task automatic check_front(input logic [31:0] w[string]);
    check("front.dc_freeze", 32'(front_cfg.dc_freeze), field("FRONT_CTRL.DC_FREEZE", w["FRONT_CTRL"]
          ));
    check("front.dc_override", 32'(front_cfg.dc_override), field(
          "FRONT_CTRL.DC_OVERRIDE", w["FRONT_CTRL"]));
    check("front.dc_shift", 32'(front_cfg.dc_shift), field("FRONT_CTRL.DC_SHIFT", w["FRONT_CTRL"]));
    check("front.iq_freeze", 32'(front_cfg.iq_freeze), field("FRONT_CTRL.IQ_FREEZE", w["FRONT_CTRL"]
          ));
    check("front.iq_override", 32'(front_cfg.iq_override), field(
          "FRONT_CTRL.IQ_OVERRIDE", w["FRONT_CTRL"]));
    check("front.iq_shift", 32'(front_cfg.iq_shift), field("FRONT_CTRL.IQ_SHIFT", w["FRONT_CTRL"]));
    check("front.agc_freeze", 32'(front_cfg.agc_freeze), field(
          "FRONT_CTRL.AGC_FREEZE", w["FRONT_CTRL"]));
    check("front.agc_override", 32'(front_cfg.agc_override), field(
          "FRONT_CTRL.AGC_OVERRIDE", w["FRONT_CTRL"]));
    check("front.agc_shift", 32'(front_cfg.agc_shift), field("FRONT_CTRL.AGC_SHIFT", w["FRONT_CTRL"]
          ));
    check("front.dc_re", 32'($unsigned(front_cfg.dc_re)), field("FRONT_DC.DC_RE", w["FRONT_DC"]));
    check("front.dc_im", 32'($unsigned(front_cfg.dc_im)), field("FRONT_DC.DC_IM", w["FRONT_DC"]));
    check("front.iq_gain", 32'($unsigned(front_cfg.iq_gain)), field(
          "FRONT_IQ.IQ_GAIN", w["FRONT_IQ"]));
    check("front.iq_phase", 32'($unsigned(front_cfg.iq_phase)), field(
          "FRONT_IQ.IQ_PHASE", w["FRONT_IQ"]));
    check("front.agc_gain", 32'(front_cfg.agc_gain), field("FRONT_AGC.AGC_GAIN", w["FRONT_AGC"]));
    check("front.agc_target", 32'(front_cfg.agc_target), field(
          "FRONT_AGC.AGC_TARGET", w["FRONT_AGC"]));
  endtask

  task automatic check_decim(input logic [31:0] w[string]);
    check("decim.stages", 32'(decim_cfg.stages), field("DECIM.STAGES", w["DECIM"]));
  endtask

  task automatic check_derot(input logic [31:0] w[string]);
    check("derot.freq", $unsigned(derot_cfg.freq), field("DEROT_FREQ.FREQ", w["DEROT_FREQ"]));
    check("derot.ramp", $unsigned(derot_cfg.ramp), field("DEROT_RAMP.RAMP", w["DEROT_RAMP"]));
    check("derot.ramp_en", 32'(derot_cfg.ramp_en), field("DEROT_CTRL.RAMP_EN", w["DEROT_CTRL"]));
    check("derot.ramp_clear", 32'(derot_cfg.ramp_clear), field(
          "DEROT_CTRL.RAMP_CLEAR", w["DEROT_CTRL"]));
  endtask

  task automatic check_mfilt(input logic [31:0] w[string], input logic [31:0] coef[MFILT_COEFS]);
    for (int k = 0; k < MFILT_COEFS; k++) begin
      check($sformatf("mfilt.coef[%0d]", k), 32'(mfilt_cfg.coef[k]), field(
            "MFILT_COEF.COEF", coef[k]));
    end
    check("mfilt.agc_freeze", 32'(mfilt_cfg.agc_freeze), field(
          "MFILT_AGC_CTRL.AGC_FREEZE", w["MFILT_AGC_CTRL"]));
    check("mfilt.agc_override", 32'(mfilt_cfg.agc_override), field(
          "MFILT_AGC_CTRL.AGC_OVERRIDE", w["MFILT_AGC_CTRL"]));
    check("mfilt.agc_shift", 32'(mfilt_cfg.agc_shift), field(
          "MFILT_AGC_CTRL.AGC_SHIFT", w["MFILT_AGC_CTRL"]));
    check("mfilt.agc_gain", 32'(mfilt_cfg.agc_gain), field("MFILT_AGC.AGC_GAIN", w["MFILT_AGC"]));
    check("mfilt.agc_target", 32'(mfilt_cfg.agc_target), field(
          "MFILT_AGC.AGC_TARGET", w["MFILT_AGC"]));
  endtask

  task automatic check_ted(input logic [31:0] w[string]);
    check("ictl.step[31:0]", ictl_cfg.step[31:0], field("ICTL_STEP_LO.STEP", w["ICTL_STEP_LO"]));
    check("ictl.step[33:32]", 32'(ictl_cfg.step[33:32]), field(
          "ICTL_STEP_HI.STEP", w["ICTL_STEP_HI"]));
    check("ted.kp_mant", 32'(ted_cfg.kp_mant), field("TED_KP.KP_MANT", w["TED_KP"]));
    check("ted.kp_exp", 32'(ted_cfg.kp_exp), field("TED_KP.KP_EXP", w["TED_KP"]));
    check("ted.ki_mant", 32'(ted_cfg.ki_mant), field("TED_KI.KI_MANT", w["TED_KI"]));
    check("ted.ki_exp", 32'(ted_cfg.ki_exp), field("TED_KI.KI_EXP", w["TED_KI"]));
    check("ted.comp_sd", 32'(ted_cfg.comp_sd), field("TED_COMP.COMP_SD", w["TED_COMP"]));
    check("ted.hold", 32'(ted_cfg.hold), field("TED_CTRL.HOLD", w["TED_CTRL"]));
    check("ted.clear", 32'(ted_cfg.clear), field("TED_CTRL.CLEAR", w["TED_CTRL"]));
    check("ted.average", 32'(ted_cfg.average), field("TED_CTRL.AVERAGE", w["TED_CTRL"]));
    check("ted.lock_win", 32'(ted_cfg.lock_win), field("TED_CTRL.LOCK_WIN", w["TED_CTRL"]));
    check("ted.lock_on", 32'(ted_cfg.lock_on), field("TED_LOCK.LOCK_ON", w["TED_LOCK"]));
    check("ted.lock_off", 32'(ted_cfg.lock_off), field("TED_LOCK.LOCK_OFF", w["TED_LOCK"]));
  endtask

  task automatic check_other(input logic [31:0] w[string]);
    check("ictl.dropout_limit", 32'(ictl_cfg.dropout_limit), field("DROPOUT.LIMIT", w["DROPOUT"]));
    check("eq.mode", 32'(eq_cfg.mode), field("EQ_CTRL.MODE", w["EQ_CTRL"]));
    check("eq.freeze", 32'(eq_cfg.freeze), field("EQ_CTRL.FREEZE", w["EQ_CTRL"]));
    check("eq.restart", 32'(eq_cfg.restart), field("EQ_CTRL.RESTART", w["EQ_CTRL"]));
    check("eq.cma_shift", 32'(eq_cfg.cma_shift), field("EQ_CTRL.CMA_SHIFT", w["EQ_CTRL"]));
    check("eq.dd_shift", 32'(eq_cfg.dd_shift), field("EQ_CTRL.DD_SHIFT", w["EQ_CTRL"]));
    check("eq.mer_shift", 32'(eq_cfg.mer_shift), field("EQ_CTRL.MER_SHIFT", w["EQ_CTRL"]));
    check("eq.cma_radius", 32'(eq_cfg.cma_radius), field("EQ_RADIUS.CMA_RADIUS", w["EQ_RADIUS"]));
    check("track.enable", 32'(track_cfg.enable), field("TRACK_CTRL.ENABLE", w["TRACK_CTRL"]));
    check("track.hold", 32'(track_cfg.hold), field("TRACK_CTRL.HOLD", w["TRACK_CTRL"]));
    check("track.slip_limit", 32'(track_cfg.slip_limit), field(
          "TRACK_CTRL.SLIP_LIMIT", w["TRACK_CTRL"]));
    check("track.kp_shift", 32'(track_cfg.kp_shift), field("TRACK_GAIN.KP_SHIFT", w["TRACK_GAIN"]));
    check("track.ki_shift", 32'(track_cfg.ki_shift), field("TRACK_GAIN.KI_SHIFT", w["TRACK_GAIN"]));
    check("fll.enable", 32'(fll_cfg.enable), field("FLL_CTRL.ENABLE", w["FLL_CTRL"]));
    check("fll.hold", 32'(fll_cfg.hold), field("FLL_CTRL.HOLD", w["FLL_CTRL"]));
    check("fll.clear", 32'(fll_cfg.clear), field("FLL_CTRL.CLEAR", w["FLL_CTRL"]));
    check("fll.track_only", 32'(fll_cfg.track_only), field("FLL_CTRL.TRACK_ONLY", w["FLL_CTRL"]));
    check("fll.pull_shift", 32'(fll_cfg.pull_shift), field("FLL_GAIN.PULL_SHIFT", w["FLL_GAIN"]));
    check("fll.track_shift", 32'(fll_cfg.track_shift), field(
          "FLL_GAIN.TRACK_SHIFT", w["FLL_GAIN"]));
    check("fll.interp_limit", 32'(fll_cfg.interp_limit), field(
          "FLL_LIMIT.INTERP_LIMIT", w["FLL_LIMIT"]));
    check("sync.search_thresh", 32'(sync_cfg.search_thresh), field(
          "SYNC_THRESH.SEARCH_THRESH", w["SYNC_THRESH"]));
    check("sync.check_thresh", 32'(sync_cfg.check_thresh), field(
          "SYNC_THRESH.CHECK_THRESH", w["SYNC_THRESH"]));
    check("sync.miss_limit", 32'(sync_cfg.miss_limit), field("SYNC_CTRL.MISS_LIMIT", w["SYNC_CTRL"]
          ));
    check("carrier.ff_enable", 32'(carrier_cfg.ff_enable), field(
          "CARRIER_CTRL.FF_ENABLE", w["CARRIER_CTRL"]));
    check("carrier.amp_enable", 32'(carrier_cfg.amp_enable), field(
          "CARRIER_CTRL.AMP_ENABLE", w["CARRIER_CTRL"]));
    check("carrier.amp_target", 32'(carrier_cfg.amp_target), field(
          "CARRIER_CTRL.AMP_TARGET", w["CARRIER_CTRL"]));
    check("demap.mer_win", 32'(demap_cfg.mer_win), field("DEMAP_CTRL.MER_WIN", w["DEMAP_CTRL"]));
    check("demap.nvar_override", 32'(demap_cfg.nvar_override), field(
          "DEMAP_CTRL.NVAR_OVERRIDE", w["DEMAP_CTRL"]));
    check("demap.nvar", 32'(demap_cfg.nvar), field("DEMAP_CTRL.NVAR", w["DEMAP_CTRL"]));
    check("demap.ring1", 32'(demap_cfg.ring1), field("DEMAP_RING.RING1", w["DEMAP_RING"]));
    check("demap.ring2", 32'(demap_cfg.ring2), field("DEMAP_RING.RING2", w["DEMAP_RING"]));
  endtask

  // every active output, and the tap select that follows its shadow word
  task automatic check_active(input logic [31:0] w[string], input logic [31:0] coef[MFILT_COEFS]);
    check_front(w);
    check_decim(w);
    check_derot(w);
    check_mfilt(w, coef);
    check_ted(w);
    check_other(w);
  endtask

  task automatic check_frame(input frame_cfg_t got, input logic [31:0] w[string],
                             input string what);
    check({what, ".uw[31:0]"}, got.uw[31:0], field("FRAME_UW_LO.UW", w["FRAME_UW_LO"]));
    check({what, ".uw[63:32]"}, got.uw[63:32], field("FRAME_UW_HI.UW", w["FRAME_UW_HI"]));
    check({what, ".uw_len"}, 32'(got.uw_len), field("FRAME_LEN.UW_LEN", w["FRAME_LEN"]));
    check({what, ".data_len"}, 32'(got.data_len), field("FRAME_LEN.DATA_LEN", w["FRAME_LEN"]));
    check({what, ".modulation"}, 32'(got.modulation), field("FRAME_MODE.MODULATION", w["FRAME_MODE"]
          ));
    check({what, ".pilot_en"}, 32'(got.pilot_en), field("FRAME_MODE.PILOT_EN", w["FRAME_MODE"]));
    check({what, ".pilot_code"}, 32'(got.pilot_code), field("FRAME_MODE.PILOT_CODE", w["FRAME_MODE"]
          ));
  endtask

  // reset values of every register, read through the bus
  task automatic check_reset_values();
    for (int i = 0; i < rdm_reg_count(); i++) begin
      if (rdm_reg_kind(i) != KIND_STATUS) begin
        rd_check(16'(rdm_reg_offset(i)), rdm_reg_reset(i, int'(GATEWAY)), {
                 "reset value of ", rdm_reg_name(i)});
      end
    end
    for (int k = 0; k < rdm_coef_count(); k++) begin
      rd_check(16'(rdm_coef_offset(k)), rdm_coef_reset(k), $sformatf(
               "reset value of MFILT_COEF_%0d", k));
    end
    for (int n = 0; n < rdm_cnt_count(); n++) begin
      rd_check(16'(rdm_cnt_offset(n)), 32'h0, $sformatf("reset value of counter %0d", n));
    end
  endtask

  task automatic do_reset(input int cycles);
    @(negedge i_clk);
    rst_n = 1'b0;
    clocks(cycles);
    rst_n = 1'b1;
  endtask

  `include "rdm_regs_tests.svh"

endmodule
