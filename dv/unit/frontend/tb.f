rtl/rdm_pkg.sv
rtl/rdm_derot_table_pkg.sv
rtl/rdm_front_sum.sv
rtl/rdm_front_acc.sv
rtl/rdm_front_gear.sv
rtl/rdm_front_agc.sv
rtl/rdm_front.sv
rtl/rdm_derot.sv
rtl/rdm_mfilt_lane.sv
rtl/rdm_mfilt.sv
dv/unit/frontend/tb_frontend_pkg.sv
dv/unit/frontend/tb_frontend_unit.sv
dv/unit/frontend/tb_frontend.sv
