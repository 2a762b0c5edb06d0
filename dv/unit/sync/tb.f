rtl/rdm_pkg.sv
rtl/rdm_eq_pkg.sv
rtl/rdm_regs_pkg.sv
rtl/rdm_ram_1p.sv
rtl/rdm_demap_sync_pkg.sv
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
dv/common/rdm_tb_sync_check.sv
dv/unit/sync/rdm_demap_sync_frame_pkg.sv
dv/unit/sync/rdm_demap_sync_golay_check.sv
dv/unit/sync/rdm_demap_sync_frame_check.sv
dv/unit/sync/rdm_demap_sync_tb.sv
dv/model/rdm_dpi.c
dv/model/rdm_chan.c
dv/model/rdm_frame.c
dv/model/rdm_rx_float.c
dv/model/rdm_demap.c
dv/model/rdm_units.c
dv/model/rdm_regmap.c
dv/model/rdm_ctrl.c
dv/model/rdm_eq.c
dv/model/rdm_track.c
dv/model/rdm_carrier_ff.c
dv/model/rdm_sync.c
