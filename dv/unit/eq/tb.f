rtl/rdm_pkg.sv
rtl/rdm_demap_apsk_pkg.sv
rtl/rdm_slicer.sv
rtl/rdm_carrier_track_pkg.sv
rtl/rdm_eq_pkg.sv
rtl/rdm_eq_filter_sym.sv
rtl/rdm_eq_filter.sv
rtl/rdm_eq_phasor.sv
rtl/rdm_eq_error.sv
rtl/rdm_eq_update_tap.sv
rtl/rdm_eq_update.sv
rtl/rdm_eq_ctrl.sv
rtl/rdm_eq_uw.sv
rtl/rdm_eq.sv
dv/unit/eq/tb_eq_model.sv
dv/unit/eq/tb_eq.sv
