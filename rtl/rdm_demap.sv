module rdm_demap
  import rdm_pkg::*;
  import rdm_demap_recip_pkg::*;
#(
    parameter bit HAS_APSK = 1'b1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  demap_cfg_t                           i_cfg,
    input  frame_cfg_t  [                   1:0] i_frame_cfg,
    input  logic                                 i_valid,
    input  sym_t        [         WORD_SYMS-1:0] i_syms,
    input  sym_tag_t    [         WORD_SYMS-1:0] i_tags,
    input  logic        [           BEATS_W-1:0] i_beats,
    output logic                                 o_valid,
    output logic        [   BEAT_LLRS*LLR_W-1:0] o_llr,
    output logic        [WORD_SYMS*2*SOFT_W-1:0] o_soft,
    output beat_info_t                           o_info,
    output demap_stat_t                          o_stat,
    output demap_evt_t                           o_evt
);

  localparam int SHIFT_W = 4;
  localparam int SLOT_W = LLR_PER_SYM * LLR_W;

  // input register, with each symbol's modulation from its own bank
  logic                     valid_r0;
  sym_t     [WORD_SYMS-1:0] syms_r0;
  sym_tag_t [WORD_SYMS-1:0] tags_r0;
  mod_e     [WORD_SYMS-1:0] mods_r0;
  logic     [  BEATS_W-1:0] beats_r0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r0 <= 1'b0;
    end else begin
      valid_r0 <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    syms_r0  <= i_syms;
    tags_r0  <= i_tags;
    beats_r0 <= i_beats;
    for (int s = 0; s < WORD_SYMS; s++) begin
      mods_r0[s] <= i_frame_cfg[i_tags[s].bank].modulation;
      if (!HAS_APSK && i_frame_cfg[i_tags[s].bank].modulation[1]) mods_r0[s] <= MOD_QPSK;
    end
  end

  // side paths: beat layout, delay lines and packing
  logic                                  mer_valid;
  sym_t [WORD_SYMS-1:0]                  mer_syms;
  logic [WORD_SYMS-1:0]                  mer_data;
  sym_t [WORD_SYMS-1:0]                  llr_syms;
  mod_e [WORD_SYMS-1:0]                  llr_mods;
  logic [WORD_SYMS-1:0][     SLOT_W-1:0] llr;
  logic [WORD_SYMS-1:0][LLR_PER_SYM-1:0] llr_sat;

  rdm_demap_side u_side (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (valid_r0),
      .i_syms     (syms_r0),
      .i_tags     (tags_r0),
      .i_mods     (mods_r0),
      .i_beats    (beats_r0),
      .i_llr      (llr),
      .i_llr_sat  (llr_sat),
      .o_mer_valid(mer_valid),
      .o_mer_syms (mer_syms),
      .o_mer_data (mer_data),
      .o_llr_syms (llr_syms),
      .o_llr_mods (llr_mods),
      .o_valid    (o_valid),
      .o_llr      (o_llr),
      .o_soft     (o_soft),
      .o_info     (o_info),
      .o_llr_sat  (o_evt.llr_sat)
  );

  // hard decisions for the mer estimator
  sym_t [WORD_SYMS-1:0] decs;

  for (genvar s = 0; s < WORD_SYMS; s++) begin : g_slicer
    rdm_slicer #(
        .HAS_APSK(HAS_APSK)
    ) u_slicer (
        .i_clk  (i_clk),
        .i_sym  (syms_r0[s]),
        .i_mod  (mods_r0[s]),
        .i_ring1(i_cfg.ring1),
        .i_ring2(i_cfg.ring2),
        .o_dec  (decs[s])
    );
  end

  // mer estimator and noise reciprocal
  logic [RECIP_W-1:0] recip;
  logic [SHIFT_W-1:0] recip_shift;
  logic               mer_done;
  logic               nvar_sat;

  rdm_demap_mer u_mer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mer_win      (i_cfg.mer_win),
      .i_nvar_override(i_cfg.nvar_override),
      .i_nvar         (i_cfg.nvar),
      .i_valid        (mer_valid),
      .i_syms         (mer_syms),
      .i_decs         (decs),
      .i_data         (mer_data),
      .o_recip        (recip),
      .o_shift        (recip_shift),
      .o_stat         (o_stat),
      .o_done         (mer_done),
      .o_nvar_sat     (nvar_sat)
  );

  // llrs
  rdm_demap_llr #(
      .HAS_APSK(HAS_APSK)
  ) u_llr (
      .i_clk  (i_clk),
      .i_ring1(i_cfg.ring1),
      .i_ring2(i_cfg.ring2),
      .i_syms (llr_syms),
      .i_mods (llr_mods),
      .i_recip(recip),
      .i_shift(recip_shift),
      .o_llr  (llr),
      .o_sat  (llr_sat)
  );

  assign o_evt.mer_done = mer_done;
  assign o_evt.nvar_sat = nvar_sat;

`ifndef SYNTHESIS
  if (!HAS_APSK) begin : g_psk_check
    for (genvar s = 0; s < WORD_SYMS; s++) begin : g_sym
      a_psk_only :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !mods_r0[s][1]);
    end
  end
`endif

endmodule
