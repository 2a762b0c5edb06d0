rtl/rdm_pkg.sv
rtl/rdm_regs_pkg.sv
rtl/rdm_ram_1p.sv
rtl/rdm_demap_sync_pkg.sv
rtl/rdm_demap_golay.sv
rtl/rdm_demap_sync_delay.sv
rtl/rdm_demap_sync_corr.sv
rtl/rdm_demap_sync_atan.sv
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
dv/unit/sync/rdm_demap_sync_frame_pkg.sv
dv/unit/sync/rdm_demap_sync_golay_check.sv
dv/unit/sync/rdm_demap_sync_frame_check.sv
dv/unit/sync/rdm_demap_sync_tb.sv
