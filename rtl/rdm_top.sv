module rdm_top
  import rdm_pkg::*;
#(
    parameter int LANES = GW_LANES,
    parameter bit HAS_EQ = GW_HAS_EQ,
    parameter bit HAS_APSK = GW_HAS_APSK,
    parameter bit HAS_SOFT = GW_HAS_SOFT,
    localparam int WORD_PTS = HAS_EQ ? GW_WORD_PTS : TM_WORD_PTS,
    localparam int BASE_W = $clog2(LANES),
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_smp_valid,
    input  cplx_t [     LANES-1:0] i_smp,
    input  logic                   i_psel,
    input  logic                   i_penable,
    input  logic                   i_pwrite,
    input  logic  [APB_ADDR_W-1:0] i_paddr,
    input  logic  [APB_DATA_W-1:0] i_pwdata,
    input  logic  [           3:0] i_pstrb,
    input  logic  [           2:0] i_pprot,
    output logic  [APB_DATA_W-1:0] o_prdata,
    output logic                   o_pready,
    output logic                   o_pslverr,
    output logic                   o_irq,
    output logic                   o_llr_tvalid,
    input  logic                   i_llr_tready,
    output logic  [   TDATA_W-1:0] o_llr_tdata,
    output logic  [   TUSER_W-1:0] o_llr_tuser,
    output logic                   o_llr_tlast,
    output logic                   o_soft_tvalid,
    input  logic                   i_soft_tready,
    output logic  [   TDATA_W-1:0] o_soft_tdata,
    output logic  [   TUSER_W-1:0] o_soft_tuser,
    output logic                   o_soft_tlast
);

  // configuration and status
  front_cfg_t                    front_cfg;
  decim_cfg_t                    decim_cfg;
  derot_cfg_t                    derot_cfg;
  mfilt_cfg_t                    mfilt_cfg;
  ictl_cfg_t                     ictl_cfg;
  ted_cfg_t                      ted_cfg;
  sync_cfg_t                     sync_cfg;
  frame_cfg_t    [          1:0] frame_cfg;
  logic                          frame_bank;
  carrier_cfg_t                  carrier_cfg;
  fll_cfg_t                      fll_cfg;
  track_cfg_t                    track_cfg;
  eq_cfg_t                       eq_cfg;
  demap_cfg_t                    demap_cfg;
  carrier_cfg_t                  carrier_cfg_held;
  track_cfg_t                    track_cfg_held;
  demap_cfg_t                    track_demap_cfg;
  demap_cfg_t                    demap_cfg_held;

  front_stat_t                   front_stat;
  front_evt_t                    front_evt;
  decim_evt_t                    decim_evt;
  derot_stat_t                   derot_stat;
  derot_evt_t                    derot_evt;
  mfilt_stat_t                   mfilt_stat;
  mfilt_evt_t                    mfilt_evt;
  ictl_evt_t                     ictl_evt;
  ted_stat_t                     ted_stat;
  ted_evt_t                      ted_evt;
  sync_stat_t                    sync_stat;
  sync_evt_t                     sync_evt;
  carrier_stat_t                 carrier_stat;
  carrier_evt_t                  carrier_evt;
  fll_stat_t                     fll_stat;
  fll_evt_t                      fll_evt;
  track_stat_t                   track_stat;
  track_evt_t                    track_evt;
  eq_stat_t                      eq_stat;
  eq_evt_t                       eq_evt;
  demap_stat_t                   demap_stat;
  demap_evt_t                    demap_evt;
  obuf_stat_t                    obuf_stat;
  obuf_evt_t                     obuf_evt;
  obuf_stat_t                    soft_stat;
  obuf_evt_t                     soft_evt;

  // commit sequencing and dropout
  logic                          commit_req;
  logic          [   STEP_W-1:0] shadow_step;
  decim_cfg_t                    shadow_decim;
  commit_apply_t                 commit_apply;
  logic                          commit_apply_now;
  commit_stat_t                  commit_stat;
  logic          [   STEP_W-1:0] commit_switch_step;
  dropout_t                      dropout;

  // final soft symbols, to the demapper and the capture
  logic                          final_valid;
  sym_t          [WORD_SYMS-1:0] final_syms;
  sym_tag_t      [WORD_SYMS-1:0] final_tags;
  logic          [  BEATS_W-1:0] final_beats;

  rdm_regs #(
      .LANES   (LANES),
      .HAS_EQ  (HAS_EQ),
      .HAS_APSK(HAS_APSK),
      .HAS_SOFT(HAS_SOFT)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_commit_req  (commit_req),
      .o_shadow_step (shadow_step),
      .o_shadow_decim(shadow_decim),
      .i_commit_apply(commit_apply),
      .i_commit_step (commit_switch_step),
      .i_commit_stat (commit_stat),
      .o_front_cfg   (front_cfg),
      .o_decim_cfg   (decim_cfg),
      .o_derot_cfg   (derot_cfg),
      .o_mfilt_cfg   (mfilt_cfg),
      .o_ictl_cfg    (ictl_cfg),
      .o_ted_cfg     (ted_cfg),
      .o_sync_cfg    (sync_cfg),
      .o_frame_cfg   (frame_cfg),
      .o_bank        (frame_bank),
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
      .i_cap_valid   (final_valid),
      .i_cap_syms    (final_syms),
      .i_cap_tags    (final_tags)
  );

  rdm_dropout u_dropout (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_limit  (ictl_cfg.dropout_limit),
      .i_valid  (i_smp_valid),
      .o_dropout(dropout)
  );

  // front end
  logic              front_valid;
  cplx_t [LANES-1:0] front_vec;
  logic              front_loud;

  rdm_front #(
      .LANES(LANES)
  ) u_front (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (front_cfg),
      .i_restart(dropout.start),
      .i_valid  (i_smp_valid),
      .i_vec    (i_smp),
      .o_valid  (front_valid),
      .o_vec    (front_vec),
      .o_stat   (front_stat),
      .o_evt    (front_evt),
      .o_loud   (front_loud)
  );

  // decimator
  logic                    commit_decim_flush;
  logic                    commit_rescale;
  logic signed [      3:0] commit_rescale_shift;
  logic                    decim_valid;
  cplx_t       [LANES-1:0] decim_vec;

  rdm_decim #(
      .LANES(LANES)
  ) u_decim (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (decim_cfg),
      .i_flush(commit_decim_flush),
      .i_valid(front_valid),
      .i_vec  (front_vec),
      .o_valid(decim_valid),
      .o_vec  (decim_vec),
      .o_evt  (decim_evt)
  );

  // derotator
  logic                     derot_valid;
  cplx_t       [ LANES-1:0] derot_vec;
  logic        [FREQ_W-1:0] derot_freq;
  logic signed [FREQ_W-1:0] fll_freq;

  rdm_derot #(
      .LANES(LANES)
  ) u_derot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (derot_cfg),
      .i_fll_freq     (fll_freq),
      .i_rescale      (commit_rescale),
      .i_rescale_shift(commit_rescale_shift),
      .i_valid        (decim_valid),
      .i_vec          (decim_vec),
      .o_valid        (derot_valid),
      .o_vec          (derot_vec),
      .o_freq         (derot_freq),
      .o_stat         (derot_stat),
      .o_evt          (derot_evt)
  );

  // matched filter
  logic               mfilt_valid;
  cplx_t [ LANES-1:0] mfilt_vec;
  logic  [FREQ_W-1:0] mfilt_freq;
  logic               mfilt_fade;
  logic               mfilt_fade_hold;
  logic               mfilt_loud;
  logic               mfilt_low;

  rdm_mfilt #(
      .LANES(LANES)
  ) u_mfilt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (mfilt_cfg),
      .i_valid    (derot_valid),
      .i_vec      (derot_vec),
      .i_freq     (derot_freq),
      .o_valid    (mfilt_valid),
      .o_vec      (mfilt_vec),
      .o_freq     (mfilt_freq),
      .o_stat     (mfilt_stat),
      .o_fade     (mfilt_fade),
      .o_fade_hold(mfilt_fade_hold),
      .o_loud     (mfilt_loud),
      .o_low      (mfilt_low),
      .o_evt      (mfilt_evt)
  );

  // timing loop
  logic signed [       CORR_W-1:0]             loop_corr;
  logic                                        place_valid;
  logic        [      COUNT_W-1:0]             place_count;
  logic                                        place_parity;
  logic        [        LANES-1:0][BASE_W-1:0] place_base;
  logic        [        LANES-1:0][  MU_W-1:0] place_mu;
  logic signed [CORR_W+BASE_W+5:0]             place_wsum;
  logic        [             31:0]             place_strobe_cnt;
  logic                                        switch_done;
  logic                                        commit_switch;
  logic        [             31:0]             commit_switch_strobe;
  logic                                        commit_ted_hold;
  logic                                        ted_hold;

  // no integration on a faded input, nor on one far above the in-band target
  assign ted_hold = commit_ted_hold || mfilt_fade || mfilt_loud;

  rdm_ictl #(
      .LANES(LANES)
  ) u_ictl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (ictl_cfg),
      .i_valid        (mfilt_valid),
      .i_dropout      (dropout),
      .i_corr         (loop_corr),
      .i_switch       (commit_switch),
      .i_switch_step  (commit_switch_step),
      .i_switch_strobe(commit_switch_strobe),
      .o_switch_done  (switch_done),
      .o_place_valid  (place_valid),
      .o_count        (place_count),
      .o_parity       (place_parity),
      .o_base         (place_base),
      .o_mu           (place_mu),
      .o_strobe_cnt   (place_strobe_cnt),
      .o_wsum         (place_wsum),
      .o_evt          (ictl_evt)
  );

  logic               interp_valid;
  logic [COUNT_W-1:0] interp_count;
  logic               interp_parity;
  sym_t [  LANES-1:0] interp_pts;
  logic [ FREQ_W-1:0] interp_freq;

  rdm_interp #(
      .LANES(LANES)
  ) u_interp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (mfilt_valid),
      .i_vec        (mfilt_vec),
      .i_freq       (mfilt_freq),
      .i_place_valid(place_valid),
      .i_count      (place_count),
      .i_parity     (place_parity),
      .i_base       (place_base),
      .i_mu         (place_mu),
      .o_valid      (interp_valid),
      .o_count      (interp_count),
      .o_parity     (interp_parity),
      .o_pts        (interp_pts),
      .o_freq       (interp_freq)
  );

  rdm_ted #(
      .LANES(LANES)
  ) u_ted (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (ted_cfg),
      .i_hold   (ted_hold),
      .i_dropout(dropout),
      .i_valid  (interp_valid),
      .i_count  (interp_count),
      .i_parity (interp_parity),
      .i_pts    (interp_pts),
      .i_wsum   (place_wsum),
      .o_corr   (loop_corr),
      .o_stat   (ted_stat),
      .o_evt    (ted_evt)
  );

  // symbol words
  logic                 word_valid;
  sym_t [ WORD_PTS-1:0] word_pts;
  logic [   FREQ_W-1:0] word_freq;
  logic [WORD_SYMS-1:0] word_flush;

  rdm_compact #(
      .LANES   (LANES),
      .WORD_PTS(WORD_PTS)
  ) u_compact (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_dropout(dropout),
      .i_valid  (interp_valid),
      .i_count  (interp_count),
      .i_parity (interp_parity),
      .i_pts    (interp_pts),
      .i_freq   (interp_freq),
      .o_valid  (word_valid),
      .o_pts    (word_pts),
      .o_freq   (word_freq),
      .o_flush  (word_flush)
  );

  // frame synchronizer
  logic                     sync_valid;
  sym_t     [ WORD_PTS-1:0] sync_pts;
  logic     [   FREQ_W-1:0] sync_freq;
  logic     [   STEP_W-1:0] sync_step;
  sym_tag_t [WORD_SYMS-1:0] sync_tags;
  logic     [  BEATS_W-1:0] sync_beats;
  logic     [         31:0] sync_out_sym;
  logic     [WORD_SYMS-1:0] sync_flush;
  logic                     sync_loss_mark;
  logic                     sync_cut_mark;
  logic                     sync_loud_mark;
  logic                     level_steady;
  logic                     level_mark;
  logic                     sync_lock_loss;
  logic                     sync_next_valid;
  logic     [         31:0] sync_next_sym;
  logic     [         13:0] sync_frame_len;
  logic                     sync_arm;
  logic     [         31:0] sync_arm_sym;
  logic                     commit_sync_cut;
  logic                     commit_arm_hold;

  // both gain loops settled near their targets
  assign level_steady = !(front_loud || mfilt_fade_hold || mfilt_loud || mfilt_low);
  assign level_mark   = !level_steady;

  rdm_demap_sync #(
      .WORD_PTS(WORD_PTS)
  ) u_sync (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (sync_cfg),
      .i_frame_cfg  (frame_cfg),
      .i_bank       (frame_bank),
      .i_dropout    (dropout),
      .i_cut        (commit_sync_cut),
      .i_arm_hold   (commit_arm_hold),
      .i_valid      (word_valid),
      .i_pts        (word_pts),
      .i_freq       (word_freq),
      .i_step       (ictl_cfg.step),
      .i_flush      (word_flush),
      .i_loud       (level_mark),
      .i_timing_lock(ted_stat.lock),
      .o_valid      (sync_valid),
      .o_pts        (sync_pts),
      .o_freq       (sync_freq),
      .o_step       (sync_step),
      .o_tags       (sync_tags),
      .o_beats      (sync_beats),
      .o_flush      (sync_flush),
      .o_loss_mark  (sync_loss_mark),
      .o_cut_mark   (sync_cut_mark),
      .o_loud_mark  (sync_loud_mark),
      .o_lock_loss  (sync_lock_loss),
      .o_out_sym    (sync_out_sym),
      .o_next_valid (sync_next_valid),
      .o_next_sym   (sync_next_sym),
      .o_frame_len  (sync_frame_len),
      .o_arm        (sync_arm),
      .o_arm_sym    (sync_arm_sym),
      .o_stat       (sync_stat),
      .o_evt        (sync_evt)
  );

  // words of each frame bank still ahead of the demapper
  logic [1:0] bank_free;

  rdm_cfg_bank u_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bank          (frame_bank),
      .i_write         (commit_apply.bank),
      .i_dropout_active(dropout.active),
      .i_sync_active   (sync_stat.state != SYNC_SEARCH),
      .i_out_valid     (sync_valid),
      .i_out_tags      (sync_tags),
      .i_last_valid    (final_valid),
      .i_last_tags     (final_tags),
      .o_free          (bank_free)
  );

  rdm_commit #(
      .LANES(LANES)
  ) u_commit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req           (commit_req),
      .i_sync_lock     (sync_stat.lock),
      .i_dropout       (dropout),
      .i_step          (shadow_step),
      .i_step_active   (ictl_cfg.step),
      .i_decim         (shadow_decim),
      .i_decim_active  (decim_cfg),
      .i_bank          (frame_bank),
      .i_spare_free    (bank_free[!frame_bank]),
      .i_next_sym_valid(sync_next_valid),
      .i_next_sym      (sync_next_sym),
      .i_frame_len     (sync_frame_len),
      .i_arm           (sync_arm),
      .i_arm_sym       (sync_arm_sym),
      .i_out_valid     (sync_valid),
      .i_out_sym       (sync_out_sym),
      .i_out_flush     (sync_flush),
      .i_place_valid   (place_valid),
      .i_strobe_cnt    (place_strobe_cnt),
      .i_count         (place_count),
      .i_parity        (place_parity),
      .i_switch_done   (switch_done),
      .o_apply         (commit_apply),
      .o_apply_now     (commit_apply_now),
      .o_ictl_switch   (commit_switch),
      .o_switch_step   (commit_switch_step),
      .o_switch_strobe (commit_switch_strobe),
      .o_decim_flush   (commit_decim_flush),
      .o_rescale       (commit_rescale),
      .o_rescale_shift (commit_rescale_shift),
      .o_ted_hold      (commit_ted_hold),
      .o_sync_cut      (commit_sync_cut),
      .o_arm_hold      (commit_arm_hold),
      .o_stat          (commit_stat)
  );

  // carrier recovery, with the equalizer between its sections in the gateway
  logic                        ff_valid;
  sym_t        [ WORD_PTS-1:0] ff_pts;
  sym_tag_t    [WORD_SYMS-1:0] ff_tags;
  logic        [  BEATS_W-1:0] ff_beats;
  logic                        ff_loss_mark;
  logic                        ff_level_mark;
  logic                        eq_valid;
  sym_t        [WORD_SYMS-1:0] eq_syms;
  sym_tag_t    [WORD_SYMS-1:0] eq_tags;
  logic        [  BEATS_W-1:0] eq_beats;
  logic signed [         15:0] track_phase;

  rdm_carrier #(
      .WORD_PTS(WORD_PTS),
      .HAS_EQ  (HAS_EQ),
      .HAS_APSK(HAS_APSK)
  ) u_carrier (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (carrier_cfg_held),
      .i_fll_cfg      (fll_cfg),
      .i_track_cfg    (track_cfg_held),
      .i_frame_cfg    (frame_cfg),
      .i_demap_cfg    (track_demap_cfg),
      .i_dropout      (dropout),
      .i_rescale      (commit_rescale),
      .i_rescale_shift(commit_rescale_shift),
      .i_lock_loss    (sync_lock_loss),
      .i_loss_mark    (sync_loss_mark),
      .i_cut_mark     (sync_cut_mark),
      .i_loud_mark    (sync_loud_mark),
      .i_valid        (sync_valid),
      .i_pts          (sync_pts),
      .i_freq         (sync_freq),
      .i_step         (sync_step),
      .i_tags         (sync_tags),
      .i_beats        (sync_beats),
      .o_fll_freq     (fll_freq),
      .o_ff_valid     (ff_valid),
      .o_ff_pts       (ff_pts),
      .o_ff_tags      (ff_tags),
      .o_ff_beats     (ff_beats),
      .o_ff_loss_mark (ff_loss_mark),
      .o_ff_level_mark(ff_level_mark),
      .i_eq_valid     (eq_valid),
      .i_eq_syms      (eq_syms),
      .i_eq_tags      (eq_tags),
      .i_eq_beats     (eq_beats),
      .o_track_phase  (track_phase),
      .o_valid        (final_valid),
      .o_syms         (final_syms),
      .o_tags         (final_tags),
      .o_beats        (final_beats),
      .o_stat         (carrier_stat),
      .o_fll_stat     (fll_stat),
      .o_fll_evt      (fll_evt),
      .o_track_stat   (track_stat),
      .o_track_evt    (track_evt),
      .o_evt          (carrier_evt)
  );

  // Settings of the other group that act after the synchronizer. A commit in lock loads them
  // as its target start leaves the synchronizer, so each reader keeps the earlier value until
  // the first word that holds only target frame symbols has left it.
  rdm_cfg_hold #(
      .WIDTH($bits(carrier_cfg_t))
  ) u_hold_carrier (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (carrier_cfg),
      .i_load (commit_apply.other),
      .i_now  (commit_apply_now),
      .i_bank (frame_bank),
      .i_valid(ff_valid),
      .i_tags (ff_tags),
      .o_cfg  (carrier_cfg_held)
  );

  rdm_cfg_hold #(
      .WIDTH($bits(track_cfg_t) + $bits(demap_cfg_t))
  ) u_hold_track (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  ({track_cfg, demap_cfg}),
      .i_load (commit_apply.other),
      .i_now  (commit_apply_now),
      .i_bank (frame_bank),
      .i_valid(final_valid),
      .i_tags (final_tags),
      .o_cfg  ({track_cfg_held, track_demap_cfg})
  );

  // the demapper reads its settings up to its latency after its input
  localparam int DEMAP_LAT = 17;

  rdm_cfg_hold #(
      .WIDTH($bits(demap_cfg_t)),
      .DELAY(DEMAP_LAT)
  ) u_hold_demap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (demap_cfg),
      .i_load (commit_apply.other),
      .i_now  (commit_apply_now),
      .i_bank (frame_bank),
      .i_valid(final_valid),
      .i_tags (final_tags),
      .o_cfg  (demap_cfg_held)
  );

  if (HAS_EQ) begin : g_eq
    eq_cfg_t    eq_cfg_wait;
    eq_cfg_t    eq_cfg_held;
    demap_cfg_t eq_demap_cfg;

    rdm_cfg_hold #(
        .WIDTH($bits(eq_cfg_t) + $bits(demap_cfg_t))
    ) u_hold_eq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_cfg  ({eq_cfg, demap_cfg}),
        .i_load (commit_apply.other),
        .i_now  (commit_apply_now),
        .i_bank (frame_bank),
        .i_valid(eq_valid),
        .i_tags (eq_tags),
        .o_cfg  ({eq_cfg_wait, eq_demap_cfg})
    );

    // the tap select is not shadowed
    always_comb begin
      eq_cfg_held = eq_cfg_wait;
      eq_cfg_held.tap_sel = eq_cfg.tap_sel;
    end

    rdm_eq #(
        .WORD_PTS(WORD_PTS)
    ) u_eq (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cfg         (eq_cfg_held),
        .i_frame_cfg   (frame_cfg),
        .i_demap_cfg   (eq_demap_cfg),
        .i_timing_lock (ted_stat.lock),
        .i_frame_lock  (sync_stat.lock),
        .i_level_steady(level_steady),
        .i_level_mark  (ff_level_mark),
        .i_mer_sig     (demap_stat.mer_sig),
        .i_mer_err     (demap_stat.mer_err),
        .i_mer_done    (demap_evt.mer_done),
        .i_dropout     (dropout),
        .i_loss_mark   (ff_loss_mark),
        .i_track_phase (track_phase),
        .i_valid       (ff_valid),
        .i_pts         (ff_pts),
        .i_tags        (ff_tags),
        .i_beats       (ff_beats),
        .o_valid       (eq_valid),
        .o_syms        (eq_syms),
        .o_tags        (eq_tags),
        .o_beats       (eq_beats),
        .o_stat        (eq_stat),
        .o_evt         (eq_evt)
    );
  end else begin : g_no_eq
    // no equalizer in this build, so the carrier's feedforward output is not looped out
    /* verilator lint_off UNUSEDSIGNAL */
    logic                        unused_ff_valid;
    sym_t        [ WORD_PTS-1:0] unused_ff_pts;
    sym_tag_t    [WORD_SYMS-1:0] unused_ff_tags;
    logic        [  BEATS_W-1:0] unused_ff_beats;
    logic                        unused_loss_mark;
    logic                        unused_level_mark;
    logic signed [         15:0] unused_track_phase;
    eq_cfg_t                     unused_eq_cfg;
    assign unused_ff_valid    = ff_valid;
    assign unused_ff_pts      = ff_pts;
    assign unused_ff_tags     = ff_tags;
    assign unused_ff_beats    = ff_beats;
    assign unused_loss_mark   = ff_loss_mark;
    assign unused_level_mark  = ff_level_mark;
    assign unused_track_phase = track_phase;
    assign unused_eq_cfg      = eq_cfg;
    /* verilator lint_on UNUSEDSIGNAL */

    assign eq_valid           = 1'b0;
    assign eq_syms            = '0;
    assign eq_tags            = '0;
    assign eq_beats           = '0;
    assign eq_stat            = '0;
    assign eq_evt             = '0;
  end

  // demapper and output
  logic                                llr_valid;
  logic       [   BEAT_LLRS*LLR_W-1:0] llr_data;
  logic       [WORD_SYMS*2*SOFT_W-1:0] soft_data;
  beat_info_t                          llr_info;

  rdm_demap #(
      .HAS_APSK(HAS_APSK)
  ) u_demap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (demap_cfg_held),
      .i_frame_cfg(frame_cfg),
      .i_valid    (final_valid),
      .i_syms     (final_syms),
      .i_tags     (final_tags),
      .i_beats    (final_beats),
      .o_valid    (llr_valid),
      .o_llr      (llr_data),
      .o_soft     (soft_data),
      .o_info     (llr_info),
      .o_stat     (demap_stat),
      .o_evt      (demap_evt)
  );

  // frame layout of each beat's frame, for the zero beats of a cut frame
  frame_layout_t llr_layout;

  rdm_obuf_layout u_layout (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_frame_cfg(frame_cfg),
      .i_valid    (sync_valid),
      .i_tags     (sync_tags),
      .i_beats    (sync_beats),
      .i_frame_id (llr_info.frame_id),
      .o_layout   (llr_layout)
  );

  // buffer rows per build
  localparam int OBUF_ROWS = LANES == GW_LANES ? GW_OBUF_ROWS : TM_OBUF_ROWS;

  rdm_obuf #(
      .DATA_W(BEAT_LLRS * LLR_W),
      .ROWS  (OBUF_ROWS)
  ) u_obuf (
      .i_clk   (i_clk),
      .i_rst_n  (i_rst_n),
      .i_dropout(dropout),
      .i_valid (llr_valid),
      .i_data  (llr_data),
      .i_info  (llr_info),
      .i_layout(llr_layout),
      .o_tvalid(o_llr_tvalid),
      .i_tready(i_llr_tready),
      .o_tdata (o_llr_tdata),
      .o_tuser (o_llr_tuser),
      .o_tlast (o_llr_tlast),
      .o_stat  (obuf_stat),
      .o_evt   (obuf_evt)
  );

  if (HAS_SOFT) begin : g_soft
    rdm_obuf #(
        .DATA_W(WORD_SYMS * 2 * SOFT_W),
        .ROWS  (OBUF_ROWS)
    ) u_soft_buf (
        .i_clk   (i_clk),
        .i_rst_n  (i_rst_n),
        .i_dropout(dropout),
        .i_valid (llr_valid),
        .i_data  (soft_data),
        .i_info  (llr_info),
        .i_layout(llr_layout),
        .o_tvalid(o_soft_tvalid),
        .i_tready(i_soft_tready),
        .o_tdata (o_soft_tdata),
        .o_tuser (o_soft_tuser),
        .o_tlast (o_soft_tlast),
        .o_stat  (soft_stat),
        .o_evt   (soft_evt)
    );
  end else begin : g_no_soft
    // no soft-symbol stream in this build, so its ready and data are not used
    /* verilator lint_off UNUSEDSIGNAL */
    logic                          unused_soft_tready;
    logic [WORD_SYMS*2*SOFT_W-1:0] unused_soft_data;
    assign unused_soft_tready = i_soft_tready;
    assign unused_soft_data   = soft_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_soft_tvalid      = 1'b0;
    assign o_soft_tdata       = '0;
    assign o_soft_tuser       = '0;
    assign o_soft_tlast       = 1'b0;
    assign soft_stat          = '0;
    assign soft_evt           = '0;
  end

`ifndef SYNTHESIS
  // interpolants leave exactly INTERP_LAT clocks after their placement
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_valid |-> ##INTERP_LAT interp_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) interp_valid |-> $past(
      place_valid, INTERP_LAT
  ) && interp_count == $past(
      place_count, INTERP_LAT
  ));

  // no stream transfer is offered from logic in reset
  assert property (@(posedge i_clk) !i_rst_n |=> !o_llr_tvalid && !o_soft_tvalid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
`endif

endmodule
