module rdm_regs
  import rdm_pkg::*;
  import rdm_regs_pkg::*;
#(
    parameter int LANES = GW_LANES,
    parameter bit HAS_EQ = GW_HAS_EQ,
    parameter bit HAS_APSK = GW_HAS_APSK,
    parameter bit HAS_SOFT = GW_HAS_SOFT
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic          [APB_ADDR_W-1:0] i_paddr,
    input  logic          [APB_DATA_W-1:0] i_pwdata,
    input  logic          [           3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection is not checked, every access is allowed
    input  logic          [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [APB_DATA_W-1:0] o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    output logic                           o_irq,
    output logic                           o_commit_req,
    output logic          [    STEP_W-1:0] o_shadow_step,
    output decim_cfg_t                     o_shadow_decim,
    input  commit_apply_t                  i_commit_apply,
    input  logic          [    STEP_W-1:0] i_commit_step,
    input  commit_stat_t                   i_commit_stat,
    output front_cfg_t                     o_front_cfg,
    output decim_cfg_t                     o_decim_cfg,
    output derot_cfg_t                     o_derot_cfg,
    output mfilt_cfg_t                     o_mfilt_cfg,
    output ictl_cfg_t                      o_ictl_cfg,
    output ted_cfg_t                       o_ted_cfg,
    output sync_cfg_t                      o_sync_cfg,
    output frame_cfg_t    [           1:0] o_frame_cfg,
    output logic                           o_bank,
    output carrier_cfg_t                   o_carrier_cfg,
    output fll_cfg_t                       o_fll_cfg,
    output track_cfg_t                     o_track_cfg,
    output eq_cfg_t                        o_eq_cfg,
    output demap_cfg_t                     o_demap_cfg,
    input  front_stat_t                    i_front_stat,
    input  front_evt_t                     i_front_evt,
    input  decim_evt_t                     i_decim_evt,
    input  derot_stat_t                    i_derot_stat,
    input  derot_evt_t                     i_derot_evt,
    input  mfilt_stat_t                    i_mfilt_stat,
    input  mfilt_evt_t                     i_mfilt_evt,
    input  ictl_evt_t                      i_ictl_evt,
    input  ted_stat_t                      i_ted_stat,
    input  ted_evt_t                       i_ted_evt,
    input  sync_stat_t                     i_sync_stat,
    input  sync_evt_t                      i_sync_evt,
    input  carrier_stat_t                  i_carrier_stat,
    input  carrier_evt_t                   i_carrier_evt,
    input  fll_stat_t                      i_fll_stat,
    input  fll_evt_t                       i_fll_evt,
    input  track_stat_t                    i_track_stat,
    input  track_evt_t                     i_track_evt,
    input  eq_stat_t                       i_eq_stat,
    input  eq_evt_t                        i_eq_evt,
    input  demap_stat_t                    i_demap_stat,
    input  demap_evt_t                     i_demap_evt,
    input  obuf_stat_t                     i_obuf_stat,
    input  obuf_evt_t                      i_obuf_evt,
    input  obuf_stat_t                     i_soft_stat,
    input  obuf_evt_t                      i_soft_evt,
    input  dropout_t                       i_dropout,
    input  logic                           i_cap_valid,
    input  sym_t          [ WORD_SYMS-1:0] i_cap_syms,
    input  sym_tag_t      [ WORD_SYMS-1:0] i_cap_tags
);

  localparam word_t BUILD_VALUE = {21'd0, HAS_SOFT, HAS_APSK, HAS_EQ, 8'(LANES)};

  // ready after reset
  logic ready_r;
  logic cap_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // pready is gated by the reset input itself so that no transfer completes in the
  // first reset cycle, before ready_r has been cleared
  assign o_pready = ready_r & i_rst_n & ~cap_wait_r;

  // shadow set and counters
  localparam cfg_words_t CFG_RESET = cfg_reset_words(HAS_EQ, LANES);

  cfg_words_t                             cfg_r;
  logic       [  COUNTERS-1:0][CNT_W-1:0] cnt;
  logic       [  IRQ_BITS-1:0]            irq_status;
  logic       [  IRQ_BITS-1:0]            irq_enable;
  logic                                   bank_r;
  logic       [           1:0]            integ_hold_r;
  logic       [APB_DATA_W-1:0]            cap_status;
  logic                                   cap_available;

  // address decode
  logic       [APB_ADDR_W-3:0]            waddr;
  logic                                   misaligned;
  logic       [ CFG_WORDS-1:0]            hit_cfg;
  logic       [STAT_WORDS-1:0]            hit_stat;
  logic       [  COUNTERS-1:0]            hit_cnt;
  logic                                   hit_id;
  logic                                   hit_build;
  logic                                   hit_ctrl;
  logic                                   hit_commit_status;
  logic                                   hit_irq_status;
  logic                                   hit_irq_enable;
  logic                                   hit_cap_status;
  logic                                   hit_cap_data;
  logic                                   hit_any;
  logic                                   hit_read_only;

  assign waddr = i_paddr[APB_ADDR_W-1:2];
  assign misaligned = |i_paddr[1:0];

  for (genvar i = 0; i < CFG_WORDS; i++) begin : g_hit_cfg
    localparam addr_t ADDR = cfg_addr(i);
    assign hit_cfg[i] = waddr == ADDR[APB_ADDR_W-1:2];
  end

  for (genvar i = 0; i < STAT_WORDS; i++) begin : g_hit_stat
    localparam addr_t ADDR = ADDR_STAT_BASE + {(APB_ADDR_W - 2)'(unsigned'(i)), 2'b00};
    assign hit_stat[i] = waddr == ADDR[APB_ADDR_W-1:2];
  end

  for (genvar i = 0; i < COUNTERS; i++) begin : g_hit_cnt
    localparam addr_t ADDR = ADDR_CNT_BASE + {(APB_ADDR_W - 2)'(unsigned'(i)), 2'b00};
    assign hit_cnt[i] = waddr == ADDR[APB_ADDR_W-1:2];
  end

  assign hit_id = waddr == ADDR_ID[APB_ADDR_W-1:2];
  assign hit_build = waddr == ADDR_BUILD[APB_ADDR_W-1:2];
  assign hit_ctrl = waddr == ADDR_CTRL[APB_ADDR_W-1:2];
  assign hit_commit_status = waddr == ADDR_COMMIT_STATUS[APB_ADDR_W-1:2];
  assign hit_irq_status = waddr == ADDR_IRQ_STATUS[APB_ADDR_W-1:2];
  assign hit_irq_enable = waddr == ADDR_IRQ_ENABLE[APB_ADDR_W-1:2];
  assign hit_cap_status = waddr == ADDR_CAP_STATUS[APB_ADDR_W-1:2];
  assign hit_cap_data = i_paddr[APB_ADDR_W-1-:2] == CAP_WINDOW_TOP;

  assign hit_read_only = hit_id | hit_build | hit_commit_status | (|hit_stat)
      | hit_cap_status | hit_cap_data;
  assign hit_any = hit_read_only | (|hit_cfg) | (|hit_cnt) | hit_ctrl | hit_irq_status
      | hit_irq_enable;

  // value checks on the word a write would leave
  word_t                   wmask;
  logic  [   UW_LEN_W-1:0] uw_len_next;
  logic  [ DATA_LEN_W-1:0] data_len_next;
  logic                    apsk_next;
  logic  [DECIM_SEL_W-1:0] decim_next;
  logic  [     STEP_W-1:0] step_shadow;
  logic                    len_bad;
  logic                    mode_bad;
  logic                    decim_bad;
  logic                    step_bad;
  logic                    commit_bad;
  logic                    value_bad;

  assign wmask = strobe_mask(i_pstrb);
  assign uw_len_next = (cfg_r[R_FRAME_LEN][UW_LEN_W-1:0] & ~wmask[UW_LEN_W-1:0])
      | (i_pwdata[UW_LEN_W-1:0] & wmask[UW_LEN_W-1:0]);
  assign data_len_next = (cfg_r[R_FRAME_LEN][16+:DATA_LEN_W] & ~wmask[16+:DATA_LEN_W])
      | (i_pwdata[16+:DATA_LEN_W] & wmask[16+:DATA_LEN_W]);
  assign apsk_next = wmask[1] ? i_pwdata[1] : cfg_r[R_FRAME_MODE][1];
  assign decim_next = wmask[0] ? i_pwdata[DECIM_SEL_W-1:0] : cfg_r[R_DECIM][DECIM_SEL_W-1:0];

  assign len_bad = uw_len_next < UW_LEN_MIN || uw_len_next > UW_LEN_MAX
      || data_len_next < DATA_LEN_MIN || data_len_next > DATA_LEN_MAX;
  assign mode_bad = !HAS_APSK && apsk_next;
  assign decim_bad = decim_next > DECIM_MAX;

  assign step_shadow = step_field(cfg_r);
  assign step_bad = step_shadow < STEP_MIN || step_shadow > STEP_MAX;
  assign commit_bad = i_pstrb[0] && i_pwdata[0] && step_bad;

  // matched-filter coefficients outside their tap's range
  logic [MFILT_COEFS-1:0] coef_bad;

  for (genvar k = 0; k < MFILT_COEFS; k++) begin : g_coef_check
    logic [COEF_W-1:0] coef_now;
    logic [COEF_W-1:0] coef_next;

    assign coef_now = $unsigned(
        mfilt_coef_value(cfg_r[R_MFILT_COEF+k][COEF_W-1:0], MFILT_COEF_W[k])
    );
    assign coef_next = (coef_now & ~wmask[COEF_W-1:0]) | (i_pwdata[COEF_W-1:0] & wmask[COEF_W-1:0]);
    assign coef_bad[k] = hit_cfg[R_MFILT_COEF+k] && !mfilt_coef_fits(coef_next, MFILT_COEF_W[k]);
  end

  assign value_bad = i_pwrite && ((hit_cfg[R_FRAME_LEN] && len_bad)
      || (hit_cfg[R_FRAME_MODE] && mode_bad) || (hit_cfg[R_DECIM] && decim_bad)
      || (hit_ctrl && commit_bad) || (|coef_bad));

  logic error;

  assign error = misaligned || !hit_any || (i_pwrite && hit_read_only) || value_bad
      || (!i_pwrite && hit_cap_data && !cap_available);

  // status words
  word_t [STAT_WORDS-1:0] stat_word;

  assign stat_word[0] = {
    20'd0, i_sync_stat.frame_id, 2'd0, i_sync_stat.state, 2'd0, i_sync_stat.lock, i_ted_stat.lock
  };
  assign stat_word[1] = {20'd0, i_sync_stat.last_header};
  assign stat_word[2] = {i_front_stat.dc_im, i_front_stat.dc_re};
  assign stat_word[3] = {i_front_stat.iq_phase, i_front_stat.iq_gain};
  assign stat_word[4] = {16'd0, i_front_stat.agc_gain};
  assign stat_word[5] = $unsigned(i_derot_stat.freq);
  assign stat_word[6] = {16'd0, i_mfilt_stat.gain};
  assign stat_word[S_TED_INTEG_LO] = i_ted_stat.integ[31:0];
  assign stat_word[S_TED_INTEG_HI] = {{30{integ_hold_r[1]}}, integ_hold_r};
  assign stat_word[9] = {16'd0, i_ted_stat.lock_metric};
  assign stat_word[10] = {i_carrier_stat.amp, i_carrier_stat.phase};
  assign stat_word[11] = i_demap_stat.mer_sig;
  assign stat_word[12] = i_demap_stat.mer_err;
  assign stat_word[13] = {16'd0, i_demap_stat.nvar};
  assign stat_word[14] = {6'd0, i_soft_stat.level, 6'd0, i_obuf_stat.level};
  assign stat_word[15] = $unsigned(i_fll_stat.freq);
  assign stat_word[16] = {i_fll_stat.residual, 14'd0, i_fll_stat.interp_en, i_fll_stat.tracking};
  assign stat_word[17] = {i_track_stat.freq, i_track_stat.phase};
  assign stat_word[18] = {16'd0, i_track_stat.uw_error};
  assign stat_word[19] = {29'd0, i_eq_stat.frozen, i_eq_stat.adapting, i_eq_stat.dd};
  assign stat_word[20] = i_eq_stat.tap;
  assign stat_word[S_FRONT_GEAR] = {
    15'd0,
    i_front_stat.gear_tracking,
    4'd0,
    i_front_stat.gear_step,
    i_front_stat.iq_shift,
    i_front_stat.dc_shift
  };

  // read data
  word_t rdata;

  always_comb begin
    rdata = '0;
    for (int i = 0; i < CFG_WORDS; i++) begin
      rdata |= hit_cfg[i] ? cfg_view(i, cfg_r[i]) : '0;
    end
    for (int i = 0; i < STAT_WORDS; i++) begin
      rdata |= hit_stat[i] ? stat_word[i] : '0;
    end
    for (int i = 0; i < COUNTERS; i++) begin
      rdata |= hit_cnt[i] ? cnt[i] : '0;
    end
    rdata |= hit_id ? ID_VALUE : '0;
    rdata |= hit_build ? BUILD_VALUE : '0;
    rdata |= hit_commit_status ? {
      28'd0, i_commit_stat.in_flight, bank_r, i_commit_stat.done, i_commit_stat.pending
    } : '0;
    rdata |= hit_irq_status ? word_t'(irq_status) : '0;
    rdata |= hit_irq_enable ? word_t'(irq_enable) : '0;
    rdata |= hit_cap_status ? cap_status : '0;
  end

  // setup sample: every edge of a selected bus that does not complete a transfer,
  // except the wait state of a capture read
  logic                    sample;
  logic                    complete;
  logic                    err_r;
  word_t                   prdata_r;
  logic  [  CFG_WORDS-1:0] sel_cfg_r;
  logic  [   COUNTERS-1:0] sel_cnt_r;
  logic                    sel_ctrl_r;
  logic                    sel_irq_status_r;
  logic                    sel_irq_enable_r;
  logic                    cap_read;
  logic                    cap_out_r;
  logic  [CAP_INDEX_W-1:0] cap_index_r;
  word_t                   cap_rdata;

  assign complete = i_psel && i_penable && o_pready;
  assign sample   = i_psel && !complete && !cap_wait_r;
  assign cap_read = sample && !error && !i_pwrite && hit_cap_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
      sel_cfg_r <= '0;
      sel_cnt_r <= '0;
      sel_ctrl_r <= 1'b0;
      sel_irq_status_r <= 1'b0;
      sel_irq_enable_r <= 1'b0;
      cap_wait_r <= 1'b0;
      cap_out_r <= 1'b0;
    end else begin
      if (sample) begin
        err_r <= error;
        sel_cfg_r <= hit_cfg & {CFG_WORDS{!misaligned}};
        sel_cnt_r <= hit_cnt & {COUNTERS{!misaligned}};
        sel_ctrl_r <= hit_ctrl && !misaligned;
        sel_irq_status_r <= hit_irq_status && !misaligned;
        sel_irq_enable_r <= hit_irq_enable && !misaligned;
      end
      cap_wait_r <= cap_read;
      cap_out_r  <= cap_read || (cap_out_r && !complete);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample) begin
      prdata_r <= error ? '0 : rdata;
    end
    if (cap_read) begin
      cap_index_r <= i_paddr[2+:CAP_INDEX_W];
    end
  end

  assign o_prdata  = cap_out_r ? cap_rdata : prdata_r;
  assign o_pslverr = err_r && i_psel && i_penable;

  // integrator snapshot for the high word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      integ_hold_r <= '0;
    end else if (sample && hit_stat[S_TED_INTEG_LO] && !misaligned && !i_pwrite) begin
      integ_hold_r <= i_ted_stat.integ[CORR_W-1:32];
    end
  end

  // write strobes
  logic  write;
  word_t wbits;
  logic  commit_req;
  logic  clear_all;
  logic  cap_arm;
  logic  commit_req_r;

  assign write = complete && i_pwrite && !err_r;
  assign wbits = i_pwdata & wmask;
  assign commit_req = write && sel_ctrl_r && wbits[0];
  assign clear_all = write && sel_ctrl_r && wbits[1];
  assign cap_arm = write && sel_cfg_r[R_CAP_CTRL] && wbits[0];

  // the arming write sets the mode it starts with
  logic cap_at_frame;

  assign cap_at_frame = wmask[1] ? i_pwdata[1] : cfg_r[R_CAP_CTRL][1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_req_r <= 1'b0;
    end else begin
      commit_req_r <= commit_req;
    end
  end

  assign o_commit_req   = commit_req_r;
  assign o_shadow_step  = step_shadow;
  assign o_shadow_decim = decim_fields(cfg_r);

  // shadow set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else begin
      for (int i = 0; i < CFG_WORDS; i++) begin
        if (write && sel_cfg_r[i]) begin
          cfg_r[i] <= (cfg_r[i] & ~(wmask & cfg_mask(i))) | (wbits & cfg_mask(i));
        end
      end
    end
  end

  // active set, one group per commit strobe
  front_cfg_t                front_cfg_r;
  decim_cfg_t                decim_cfg_r;
  derot_cfg_t                derot_cfg_r;
  mfilt_cfg_t                mfilt_cfg_r;
  logic         [STEP_W-1:0] step_r;
  ted_cfg_t                  ted_cfg_r;
  frame_cfg_t   [       1:0] frame_cfg_r;
  logic         [      15:0] dropout_limit_r;
  sync_cfg_t                 sync_cfg_r;
  carrier_cfg_t              carrier_cfg_r;
  fll_cfg_t                  fll_cfg_r;
  track_cfg_t                track_cfg_r;
  eq_cfg_t                   eq_cfg_r;
  demap_cfg_t                demap_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_cfg_r <= front_fields(CFG_RESET);
    end else if (i_commit_apply.front) begin
      front_cfg_r <= front_fields(cfg_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decim_cfg_r <= decim_fields(CFG_RESET);
    end else if (i_commit_apply.decim) begin
      decim_cfg_r <= decim_fields(cfg_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      derot_cfg_r <= derot_fields(CFG_RESET);
    end else if (i_commit_apply.derot) begin
      derot_cfg_r <= derot_fields(cfg_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mfilt_cfg_r <= mfilt_fields(CFG_RESET);
    end else if (i_commit_apply.mfilt) begin
      mfilt_cfg_r <= mfilt_fields(cfg_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ted_cfg_r <= ted_fields(CFG_RESET);
      step_r <= step_field(CFG_RESET);
    end else if (i_commit_apply.ted) begin
      ted_cfg_r <= ted_fields(cfg_r);
      step_r <= i_commit_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_cfg_r[0] <= frame_fields(CFG_RESET);
      frame_cfg_r[1] <= frame_fields(CFG_RESET);
      bank_r <= 1'b0;
    end else if (i_commit_apply.bank) begin
      frame_cfg_r[!bank_r] <= frame_fields(cfg_r);
      bank_r <= !bank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropout_limit_r <= dropout_field(CFG_RESET);
      sync_cfg_r <= sync_fields(CFG_RESET);
      carrier_cfg_r <= carrier_fields(CFG_RESET);
      fll_cfg_r <= fll_fields(CFG_RESET);
      track_cfg_r <= track_fields(CFG_RESET);
      eq_cfg_r <= eq_fields(CFG_RESET);
      demap_cfg_r <= demap_fields(CFG_RESET);
    end else if (i_commit_apply.other) begin
      dropout_limit_r <= dropout_field(cfg_r);
      sync_cfg_r <= sync_fields(cfg_r);
      carrier_cfg_r <= carrier_fields(cfg_r);
      fll_cfg_r <= fll_fields(cfg_r);
      track_cfg_r <= track_fields(cfg_r);
      eq_cfg_r <= eq_fields(cfg_r);
      demap_cfg_r <= demap_fields(cfg_r);
    end
  end

  assign o_front_cfg = front_cfg_r;
  assign o_decim_cfg = decim_cfg_r;
  assign o_derot_cfg = derot_cfg_r;
  assign o_mfilt_cfg = mfilt_cfg_r;
  assign o_ictl_cfg = '{step: step_r, dropout_limit: dropout_limit_r};
  assign o_ted_cfg = ted_cfg_r;
  assign o_sync_cfg = sync_cfg_r;
  assign o_frame_cfg = frame_cfg_r;
  assign o_bank = bank_r;
  assign o_carrier_cfg = carrier_cfg_r;
  assign o_fll_cfg = fll_cfg_r;
  assign o_track_cfg = track_cfg_r;
  assign o_demap_cfg = demap_cfg_r;

  // the tap select is not shadowed
  always_comb begin
    o_eq_cfg = eq_cfg_r;
    o_eq_cfg.tap_sel = cfg_r[R_EQ_TAP_SEL][EQ_TAP_SEL_W-1:0];
  end

  // capture
  logic cap_done;

  rdm_regs_capture u_capture (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arm      (cap_arm),
      .i_at_frame (cap_at_frame),
      .i_valid    (i_cap_valid),
      .i_syms     (i_cap_syms),
      .i_tags     (i_cap_tags),
      .i_rd       (cap_wait_r),
      .i_rd_index (cap_index_r),
      .o_rd_data  (cap_rdata),
      .o_available(cap_available),
      .o_status   (cap_status),
      .o_done     (cap_done)
  );

  // counters and interrupt
  logic [COUNTERS-1:0] cnt_clear;
  logic [IRQ_BITS-1:0] irq_clear;

  assign cnt_clear = ({COUNTERS{write && (|i_pstrb)}} & sel_cnt_r) | {COUNTERS{clear_all}};
  assign irq_clear = (write && sel_irq_status_r) ? wbits[IRQ_BITS-1:0] : '0;

  rdm_regs_events u_events (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_front_evt  (i_front_evt),
      .i_decim_evt  (i_decim_evt),
      .i_derot_evt  (i_derot_evt),
      .i_mfilt_evt  (i_mfilt_evt),
      .i_ictl_evt   (i_ictl_evt),
      .i_ted_evt    (i_ted_evt),
      .i_sync_evt   (i_sync_evt),
      .i_carrier_evt(i_carrier_evt),
      .i_fll_evt    (i_fll_evt),
      .i_track_evt  (i_track_evt),
      .i_eq_evt     (i_eq_evt),
      .i_demap_evt  (i_demap_evt),
      .i_obuf_evt   (i_obuf_evt),
      .i_soft_evt   (i_soft_evt),
      .i_dropout    (i_dropout),
      .i_commit_done(i_commit_stat.done),
      .i_cap_done   (cap_done),
      .i_cnt_clear  (cnt_clear),
      .i_irq_clear  (irq_clear),
      .i_enable_we  (write && sel_irq_enable_r),
      .i_enable_mask(wmask[IRQ_BITS-1:0]),
      .i_enable_bits(wbits[IRQ_BITS-1:0]),
      .o_cnt        (cnt),
      .o_irq_status (irq_status),
      .o_irq_enable (irq_enable),
      .o_irq        (o_irq)
  );

`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_apb_enable_needs_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_apb_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));

  // a capture read waits exactly one cycle
  a_capture_wait_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_wait_r |=> !cap_wait_r);

  a_capture_wait_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_wait_r |-> i_psel && i_penable);

  a_bank_moves_on_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_commit_apply.bank
  ) |-> $stable(
      bank_r
  ));

  a_commit_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_req |=> !o_commit_req);

  a_one_hot_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sel_cfg_r, sel_cnt_r, sel_ctrl_r, sel_irq_status_r, sel_irq_enable_r}
  ));

  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    // the bank in use never changes under the synchronizer
    a_active_bank_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $past(
        bank_r
    ) == 1'(unsigned'(b)) && bank_r == 1'(unsigned'(b)) |-> $stable(
        frame_cfg_r[b]
    ));
  end
`endif

endmodule
