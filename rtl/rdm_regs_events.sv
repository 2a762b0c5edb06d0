module rdm_regs_events
  import rdm_pkg::*;
  import rdm_regs_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  front_evt_t                             i_front_evt,
    input  decim_evt_t                             i_decim_evt,
    input  derot_evt_t                             i_derot_evt,
    input  mfilt_evt_t                             i_mfilt_evt,
    input  ictl_evt_t                              i_ictl_evt,
    input  ted_evt_t                               i_ted_evt,
    input  sync_evt_t                              i_sync_evt,
    input  carrier_evt_t                           i_carrier_evt,
    input  fll_evt_t                               i_fll_evt,
    input  track_evt_t                             i_track_evt,
    input  eq_evt_t                                i_eq_evt,
    input  demap_evt_t                             i_demap_evt,
    input  obuf_evt_t                              i_obuf_evt,
    input  obuf_evt_t                              i_soft_evt,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the start of a dropout is counted
    input  dropout_t                               i_dropout,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_commit_done,
    input  logic                                   i_cap_done,
    input  logic         [COUNTERS-1:0]            i_cnt_clear,
    input  logic         [IRQ_BITS-1:0]            i_irq_clear,
    input  logic                                   i_enable_we,
    input  logic         [IRQ_BITS-1:0]            i_enable_mask,
    input  logic         [IRQ_BITS-1:0]            i_enable_bits,
    output logic         [COUNTERS-1:0][CNT_W-1:0] o_cnt,
    output logic         [IRQ_BITS-1:0]            o_irq_status,
    output logic         [IRQ_BITS-1:0]            o_irq_enable,
    output logic                                   o_irq
);

  // events in counter order
  evt_cnt_t [COUNTERS-1:0] evt;
  logic     [COUNTERS-1:0] evt_seen;

  assign evt[0] = i_front_evt.dc_sat;
  assign evt[1] = i_front_evt.iq_sat;
  assign evt[2] = i_front_evt.agc_sat;
  assign evt[3] = EVT_W'(i_front_evt.loop_sat);
  assign evt[4] = EVT_W'(i_derot_evt.freq_sat);
  assign evt[5] = i_derot_evt.mult_sat;
  assign evt[6] = i_mfilt_evt.out_sat;
  assign evt[7] = i_mfilt_evt.gain_sat;
  assign evt[8] = EVT_W'(i_mfilt_evt.loop_sat);
  assign evt[9] = EVT_W'(i_ictl_evt.clamp);
  assign evt[10] = EVT_W'(i_ted_evt.int_sat);
  assign evt[C_TED_LOCK_GAIN] = EVT_W'(i_ted_evt.lock_gain);
  assign evt[C_TED_LOCK_LOSS] = EVT_W'(i_ted_evt.lock_loss);
  assign evt[13] = EVT_W'(i_sync_evt.frame_ok);
  assign evt[C_SYNC_UW_MISS] = EVT_W'(i_sync_evt.uw_miss);
  assign evt[C_SYNC_SLIP] = EVT_W'(i_sync_evt.slip);
  assign evt[C_SYNC_SLIP_DROP] = EVT_W'(i_sync_evt.slip_drop);
  assign evt[C_SYNC_HDR_FAIL] = EVT_W'(i_sync_evt.hdr_fail);
  assign evt[C_SYNC_HDR_MISM] = EVT_W'(i_sync_evt.hdr_mismatch);
  assign evt[C_SYNC_LOCK_GAIN] = EVT_W'(i_sync_evt.lock_gain);
  assign evt[C_SYNC_LOCK_LOSS] = EVT_W'(i_sync_evt.lock_loss);
  assign evt[C_CARRIER_ROT_SAT] = i_carrier_evt.rot_sat;
  assign evt[22] = EVT_W'(i_carrier_evt.ref_miss);
  assign evt[C_DEMAP_LLR_SAT] = i_demap_evt.llr_sat;
  assign evt[C_DEMAP_MER_DONE] = EVT_W'(i_demap_evt.mer_done);
  assign evt[25] = EVT_W'(i_obuf_evt.frame_out);
  assign evt[C_OBUF_FRAME_DROP] = EVT_W'(i_obuf_evt.frame_drop);
  assign evt[C_OBUF_FRAME_ABORT] = EVT_W'(i_obuf_evt.frame_abort);
  assign evt[28] = EVT_W'(i_soft_evt.frame_out);
  assign evt[C_SOFT_FRAME_DROP] = EVT_W'(i_soft_evt.frame_drop);
  assign evt[C_SOFT_FRAME_ABORT] = EVT_W'(i_soft_evt.frame_abort);
  assign evt[C_DECIM_SAT] = i_decim_evt.sat;
  assign evt[C_FLL_FREQ_SAT] = EVT_W'(i_fll_evt.freq_sat);
  assign evt[C_FLL_EST_SAT] = EVT_W'(i_fll_evt.est_sat);
  assign evt[34] = EVT_W'(i_fll_evt.stage_change);
  assign evt[C_TRACK_SLIP] = EVT_W'(i_track_evt.slip);
  assign evt[C_TRACK_SLIP_ABORT] = EVT_W'(i_track_evt.slip_abort);
  assign evt[C_TRACK_INT_SAT] = EVT_W'(i_track_evt.int_sat);
  assign evt[38] = EVT_W'(i_eq_evt.restart);
  assign evt[39] = EVT_W'(i_eq_evt.uw_restart);
  assign evt[C_EQ_TAP_SAT] = i_eq_evt.tap_sat;
  assign evt[C_EQ_ACC_SAT] = i_eq_evt.acc_sat;
  assign evt[C_DEMAP_NVAR_SAT] = EVT_W'(i_demap_evt.nvar_sat);
  assign evt[C_DROPOUT] = EVT_W'(i_dropout.start);
  assign evt[C_SYNC_CUT] = EVT_W'(i_sync_evt.cut);
  assign evt[C_CARRIER_ZERO_REF] = EVT_W'(i_carrier_evt.zero_ref);

  rdm_regs_counters #(
      .COUNTERS(COUNTERS)
  ) u_counters (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_evt     (evt),
      .i_clear   (i_cnt_clear),
      .o_cnt     (o_cnt),
      .o_evt_seen(evt_seen)
  );

  // commit done, through the same stage as the events
  logic commit_done_prev_r;
  logic commit_done_rise_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_done_prev_r <= 1'b0;
      commit_done_rise_r <= 1'b0;
    end else begin
      commit_done_prev_r <= i_commit_done;
      commit_done_rise_r <= i_commit_done && !commit_done_prev_r;
    end
  end

  // interrupt
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_enable_r;

  always_comb begin
    irq_set = '0;
    irq_set[0] = evt_seen[C_TED_LOCK_GAIN];
    irq_set[1] = evt_seen[C_TED_LOCK_LOSS];
    irq_set[2] = evt_seen[C_SYNC_LOCK_GAIN];
    irq_set[3] = evt_seen[C_SYNC_LOCK_LOSS];
    irq_set[4] = evt_seen[C_SYNC_HDR_FAIL];
    irq_set[5] = evt_seen[C_SYNC_HDR_MISM];
    irq_set[6] = evt_seen[C_SYNC_SLIP];
    irq_set[7] = evt_seen[C_SYNC_SLIP_DROP];
    irq_set[8] = evt_seen[C_OBUF_FRAME_DROP];
    irq_set[9] = evt_seen[C_OBUF_FRAME_ABORT];
    irq_set[10] = evt_seen[C_SOFT_FRAME_DROP];
    irq_set[11] = evt_seen[C_SOFT_FRAME_ABORT];
    irq_set[I_SATURATION] = |(evt_seen & SAT_COUNTERS);
    irq_set[I_COMMIT_DONE] = commit_done_rise_r;
    irq_set[14] = evt_seen[C_DEMAP_MER_DONE];
    irq_set[15] = evt_seen[C_SYNC_UW_MISS];
    irq_set[I_CYCLE_SLIP] = evt_seen[C_TRACK_SLIP];
    irq_set[I_DROPOUT] = evt_seen[C_DROPOUT];
    irq_set[I_FRAME_DROP] = evt_seen[C_SYNC_HDR_FAIL] | evt_seen[C_SYNC_HDR_MISM]
        | evt_seen[C_SYNC_SLIP_DROP] | evt_seen[C_OBUF_FRAME_DROP] | evt_seen[C_SOFT_FRAME_DROP]
        | evt_seen[C_TRACK_SLIP_ABORT] | evt_seen[C_SYNC_CUT];
    irq_set[I_CAPTURE_DONE] = i_cap_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~i_irq_clear) | irq_set;
      if (i_enable_we) begin
        irq_enable_r <= (irq_enable_r & ~i_enable_mask) | i_enable_bits;
      end
    end
  end

  assign o_irq_status = irq_status_r;
  assign o_irq_enable = irq_enable_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(o_irq_status & o_irq_enable));

  a_status_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (($past(
      irq_status_r
  ) & ~$past(
      i_irq_clear
  )) & ~irq_status_r) == '0);
`endif

endmodule
