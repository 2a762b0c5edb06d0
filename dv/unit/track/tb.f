rtl/rdm_pkg.sv
rtl/rdm_demap_apsk_pkg.sv
rtl/rdm_carrier_track_pkg.sv
rtl/rdm_slicer.sv
rtl/rdm_carrier_track_uw.sv
rtl/rdm_carrier_track_atan.sv
rtl/rdm_carrier_track_rot.sv
rtl/rdm_carrier_track.sv
dv/unit/demap/tb_demap_model.sv
dv/unit/track/tb_track.sv
