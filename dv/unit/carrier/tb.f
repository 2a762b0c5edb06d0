rtl/rdm_pkg.sv
rtl/rdm_demap_apsk_pkg.sv
rtl/rdm_carrier_track_pkg.sv
rtl/rdm_carrier_pkg.sv
rtl/rdm_ram_1p.sv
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
rtl/rdm_slicer.sv
rtl/rdm_carrier_track_uw.sv
rtl/rdm_carrier_track_atan.sv
rtl/rdm_carrier_track_rot.sv
rtl/rdm_carrier_track.sv
rtl/rdm_carrier.sv
dv/unit/carrier/tb_carrier.sv
dv/unit/carrier/tb_carrier_fll.sv
dv/unit/carrier/tb_carrier_unit.sv
