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
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_smp_valid,
  input  cplx_t [LANES-1:0]     i_smp,
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [3:0]            i_pstrb,
  input  logic [2:0]            i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  output logic                  o_irq,
  output logic                  o_llr_tvalid,
  input  logic                  i_llr_tready,
  output logic [TDATA_W-1:0]    o_llr_tdata,
  output logic [TUSER_W-1:0]    o_llr_tuser,
  output logic                  o_llr_tlast,
  output logic                  o_soft_tvalid,
  input  logic                  i_soft_tready,
  output logic [TDATA_W-1:0]    o_soft_tdata,
  output logic [TUSER_W-1:0]    o_soft_tuser,
  output logic                  o_soft_tlast
);

  // configuration and status
  front_cfg_t       front_cfg;
  derot_cfg_t       derot_cfg;
  mfilt_cfg_t       mfilt_cfg;
  ictl_cfg_t        ictl_cfg;
  ted_cfg_t         ted_cfg;
  sync_cfg_t        sync_cfg;
  frame_cfg_t [1:0] frame_cfg;
  logic             frame_bank;
  carrier_cfg_t     carrier_cfg;
  demap_cfg_t       demap_cfg;

  front_stat_t   front_stat;
  front_evt_t    front_evt;
  derot_stat_t   derot_stat;
  derot_evt_t    derot_evt;
  mfilt_stat_t   mfilt_stat;
  mfilt_evt_t    mfilt_evt;
  ictl_evt_t     ictl_evt;
  ted_stat_t     ted_stat;
  ted_evt_t      ted_evt;
  sync_stat_t    sync_stat;
  sync_evt_t     sync_evt;
  carrier_stat_t carrier_stat;
  carrier_evt_t  carrier_evt;
  demap_stat_t   demap_stat;
  demap_evt_t    demap_evt;
  obuf_stat_t    obuf_stat;
  obuf_evt_t     obuf_evt;
  obuf_stat_t    soft_stat;
  obuf_evt_t     soft_evt;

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
    .o_front_cfg   (front_cfg),
    .o_derot_cfg   (derot_cfg),
    .o_mfilt_cfg   (mfilt_cfg),
    .o_ictl_cfg    (ictl_cfg),
    .o_ted_cfg     (ted_cfg),
    .o_sync_cfg    (sync_cfg),
    .o_frame_cfg   (frame_cfg),
    .o_bank        (frame_bank),
    .o_carrier_cfg (carrier_cfg),
    .o_demap_cfg   (demap_cfg),
    .i_front_stat  (front_stat),
    .i_front_evt   (front_evt),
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
    .i_demap_stat  (demap_stat),
    .i_demap_evt   (demap_evt),
    .i_obuf_stat   (obuf_stat),
    .i_obuf_evt    (obuf_evt),
    .i_soft_stat   (soft_stat),
    .i_soft_evt    (soft_evt)
  );

  // front end
  logic              front_valid;
  cplx_t [LANES-1:0] front_vec;

  rdm_front #(
    .LANES(LANES)
  ) u_front (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg  (front_cfg),
    .i_valid(i_smp_valid),
    .i_vec  (i_smp),
    .o_valid(front_valid),
    .o_vec  (front_vec),
    .o_stat (front_stat),
    .o_evt  (front_evt)
  );

  // decimator
  decim_cfg_t        decim_cfg;
  decim_evt_t        decim_evt;
  logic              decim_valid;
  cplx_t [LANES-1:0] decim_vec;

  assign decim_cfg = '0;

  rdm_decim #(
    .LANES(LANES)
  ) u_decim (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg  (decim_cfg),
    .i_flush(1'b0),
    .i_valid(front_valid),
    .i_vec  (front_vec),
    .o_valid(decim_valid),
    .o_vec  (decim_vec),
    .o_evt  (decim_evt)
  );

  // derotator
  logic                     derot_valid;
  cplx_t [LANES-1:0]        derot_vec;
  logic [FREQ_W-1:0]        derot_freq;
  logic signed [FREQ_W-1:0] fll_freq;

  // the frequency-locked loop is not built yet, so the steering input stays at zero
  assign fll_freq = '0;

  rdm_derot #(
    .LANES(LANES)
  ) u_derot (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_cfg     (derot_cfg),
    .i_fll_freq(fll_freq),
    .i_rescale (1'b0),
    .i_rescale_shift(4'sd0),
    .i_valid   (decim_valid),
    .i_vec     (decim_vec),
    .o_valid   (derot_valid),
    .o_vec     (derot_vec),
    .o_freq    (derot_freq),
    .o_stat    (derot_stat),
    .o_evt     (derot_evt)
  );

  // matched filter
  logic              mfilt_valid;
  cplx_t [LANES-1:0] mfilt_vec;
  logic [FREQ_W-1:0] mfilt_freq;

  rdm_mfilt #(
    .LANES(LANES)
  ) u_mfilt (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg  (mfilt_cfg),
    .i_valid(derot_valid),
    .i_vec  (derot_vec),
    .i_freq (derot_freq),
    .o_valid(mfilt_valid),
    .o_vec  (mfilt_vec),
    .o_freq (mfilt_freq),
    .o_stat (mfilt_stat),
    .o_evt  (mfilt_evt)
  );

  // timing loop
  logic signed [CORR_W-1:0]            loop_corr;
  logic                                place_valid;
  logic [COUNT_W-1:0]                  place_count;
  logic                                place_parity;
  logic [LANES-1:0][BASE_W-1:0]        place_base;
  logic [LANES-1:0][MU_W-1:0]          place_mu;
  logic signed [CORR_W+BASE_W+5:0]     place_wsum;

  // the sequence numbers and the switch acknowledge serve frame-boundary commits, not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0]                         place_vec_seq;
  logic [31:0]                         place_strobe_cnt;
  logic                                switch_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // scheduled rate switches come with frame-boundary commits, which are not built yet
  rdm_ictl #(
    .LANES(LANES)
  ) u_ictl (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (ictl_cfg),
    .i_valid        (mfilt_valid),
    .i_corr         (loop_corr),
    .i_switch       (1'b0),
    .i_switch_step  (ictl_cfg.step),
    .i_switch_strobe(32'd0),
    .o_switch_done  (switch_done),
    .o_place_valid  (place_valid),
    .o_count        (place_count),
    .o_parity       (place_parity),
    .o_base         (place_base),
    .o_mu           (place_mu),
    .o_vec_seq      (place_vec_seq),
    .o_strobe_cnt   (place_strobe_cnt),
    .o_wsum         (place_wsum),
    .o_evt          (ictl_evt)
  );

  logic               interp_valid;
  logic [COUNT_W-1:0] interp_count;
  logic               interp_parity;
  sym_t [LANES-1:0]   interp_pts;
  logic [FREQ_W-1:0]  interp_freq;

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
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_cfg   (ted_cfg),
    .i_valid (interp_valid),
    .i_count (interp_count),
    .i_parity(interp_parity),
    .i_pts   (interp_pts),
    .i_wsum  (place_wsum),
    .o_corr  (loop_corr),
    .o_stat  (ted_stat),
    .o_evt   (ted_evt)
  );

  // symbol words
  logic                word_valid;
  sym_t [WORD_PTS-1:0] word_pts;
  logic [FREQ_W-1:0]   word_freq;

  rdm_compact #(
    .LANES   (LANES),
    .WORD_PTS(WORD_PTS)
  ) u_compact (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (interp_valid),
    .i_count (interp_count),
    .i_parity(interp_parity),
    .i_pts   (interp_pts),
    .i_freq  (interp_freq),
    .o_valid (word_valid),
    .o_pts   (word_pts),
    .o_freq  (word_freq)
  );

  // frame synchronizer
  logic                     sync_valid;
  sym_t [WORD_PTS-1:0]      sync_pts;
  logic [FREQ_W-1:0]        sync_freq;
  sym_tag_t [WORD_SYMS-1:0] sync_tags;
  logic [BEATS_W-1:0]       sync_beats;

  rdm_demap_sync #(
    .WORD_PTS(WORD_PTS)
  ) u_sync (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (sync_cfg),
    .i_frame_cfg(frame_cfg),
    .i_bank     (frame_bank),
    .i_valid    (word_valid),
    .i_pts      (word_pts),
    .i_freq     (word_freq),
    .o_valid    (sync_valid),
    .o_pts      (sync_pts),
    .o_freq     (sync_freq),
    .o_tags     (sync_tags),
    .o_beats    (sync_beats),
    .o_stat     (sync_stat),
    .o_evt      (sync_evt)
  );

  // carrier feedforward
  logic                     ff_valid;
  sym_t [WORD_PTS-1:0]      ff_pts;
  sym_tag_t [WORD_SYMS-1:0] ff_tags;
  logic [BEATS_W-1:0]       ff_beats;

  rdm_carrier_ff #(
    .WORD_PTS(WORD_PTS)
  ) u_carrier_ff (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (carrier_cfg),
    .i_frame_cfg(frame_cfg),
    .i_valid    (sync_valid),
    .i_pts      (sync_pts),
    .i_freq     (sync_freq),
    .i_tags     (sync_tags),
    .i_beats    (sync_beats),
    .o_valid    (ff_valid),
    .o_pts      (ff_pts),
    .o_tags     (ff_tags),
    .o_beats    (ff_beats),
    .o_stat     (carrier_stat),
    .o_evt      (carrier_evt)
  );

  // on-time points; the equalizer and the tracking section are not built yet
  sym_t [WORD_SYMS-1:0] final_syms;

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_ontime
    assign final_syms[s] = ff_pts[s*WORD_PTS/WORD_SYMS];
  end

  // demapper and output
  logic                          llr_valid;
  logic [BEAT_LLRS*LLR_W-1:0]    llr_data;
  logic [WORD_SYMS*2*SOFT_W-1:0] soft_data;
  beat_info_t                    llr_info;

  rdm_demap u_demap (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (demap_cfg),
    .i_frame_cfg(frame_cfg),
    .i_valid    (ff_valid),
    .i_syms     (final_syms),
    .i_tags     (ff_tags),
    .i_beats    (ff_beats),
    .o_valid    (llr_valid),
    .o_llr      (llr_data),
    .o_soft     (soft_data),
    .o_info     (llr_info),
    .o_stat     (demap_stat),
    .o_evt      (demap_evt)
  );

  rdm_obuf #(
    .DATA_W(BEAT_LLRS * LLR_W)
  ) u_obuf (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (llr_valid),
    .i_data  (llr_data),
    .i_info  (llr_info),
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
      .DATA_W(WORD_SYMS * 2 * SOFT_W)
    ) u_soft_buf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (llr_valid),
      .i_data  (soft_data),
      .i_info  (llr_info),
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
    assign unused_soft_data = soft_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_soft_tvalid = 1'b0;
    assign o_soft_tdata  = '0;
    assign o_soft_tuser  = '0;
    assign o_soft_tlast  = 1'b0;
    assign soft_stat     = '0;
    assign soft_evt      = '0;
  end

endmodule
