rtl/rdm_pkg.sv
rtl/rdm_eq_pkg.sv
rtl/rdm_regs_pkg.sv
rtl/rdm_demap_apsk_pkg.sv
rtl/rdm_carrier_track_pkg.sv
rtl/rdm_decim_coef_pkg.sv
rtl/rdm_demap_sync_pkg.sv
rtl/rdm_carrier_pkg.sv
rtl/rdm_derot_table_pkg.sv
rtl/rdm_ram_1p.sv
rtl/rdm_regs_counters.sv
rtl/rdm_regs_events.sv
rtl/rdm_regs_capture.sv
rtl/rdm_regs.sv
rtl/rdm_front_sum.sv
rtl/rdm_front_acc.sv
rtl/rdm_front_gear.sv
rtl/rdm_front_agc.sv
rtl/rdm_front.sv
rtl/rdm_decim_stage.sv
rtl/rdm_decim_gearbox.sv
rtl/rdm_decim.sv
rtl/rdm_derot.sv
rtl/rdm_mfilt_lane.sv
rtl/rdm_mfilt.sv
rtl/rdm_ictl.sv
rtl/rdm_interp_coef_pkg.sv
rtl/rdm_interp_branch.sv
rtl/rdm_interp_horner.sv
rtl/rdm_interp.sv
rtl/rdm_ted.sv
rtl/rdm_compact.sv
rtl/rdm_demap_golay.sv
rtl/rdm_demap_sync_delay.sv
rtl/rdm_demap_sync_corr.sv
rtl/rdm_demap_sync_atan.sv
rtl/rdm_demap_sync_refine.sv
rtl/rdm_demap_sync_hdr.sv
rtl/rdm_demap_sync_freq.sv
rtl/rdm_demap_sync_coh.sv
rtl/rdm_demap_sync_len.sv
rtl/rdm_demap_sync_tag.sv
rtl/rdm_demap_sync_search.sv
rtl/rdm_demap_sync_fly.sv
rtl/rdm_demap_sync_out.sv
rtl/rdm_demap_sync_issue.sv
rtl/rdm_demap_sync_ctrl.sv
rtl/rdm_demap_sync.sv
rtl/rdm_carrier_recip.sv
rtl/rdm_carrier_slope.sv
rtl/rdm_carrier_cordic.sv
rtl/rdm_carrier_tag_start.sv
rtl/rdm_carrier_tag_sum.sv
rtl/rdm_carrier_tag.sv
rtl/rdm_carrier_ref.sv
rtl/rdm_carrier_rotate.sv
rtl/rdm_carrier_ff.sv
rtl/rdm_carrier_fll_est.sv
rtl/rdm_carrier_fll.sv
rtl/rdm_carrier.sv
rtl/rdm_demap_recip_pkg.sv
rtl/rdm_slicer.sv
rtl/rdm_demap_metric.sv
rtl/rdm_carrier_track_rot.sv
rtl/rdm_carrier_track_uw.sv
rtl/rdm_carrier_track_atan.sv
rtl/rdm_carrier_track.sv
rtl/rdm_demap_mer.sv
rtl/rdm_demap_llr.sv
rtl/rdm_demap_side.sv
rtl/rdm_demap.sv
rtl/rdm_obuf_layout.sv
rtl/rdm_obuf.sv
rtl/rdm_dropout.sv
rtl/rdm_cfg_bank.sv
rtl/rdm_cfg_hold.sv
rtl/rdm_commit.sv
rtl/rdm_eq_filter_sym.sv
rtl/rdm_eq_filter.sv
rtl/rdm_eq_phasor.sv
rtl/rdm_eq_error.sv
rtl/rdm_eq_update_tap.sv
rtl/rdm_eq_update.sv
rtl/rdm_eq_ctrl.sv
rtl/rdm_eq_uw.sv
rtl/rdm_eq.sv
rtl/rdm_top.sv
rtl/rdm_gateway.sv
