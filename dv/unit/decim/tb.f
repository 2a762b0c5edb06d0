rtl/rdm_pkg.sv
rtl/rdm_decim_coef_pkg.sv
rtl/rdm_decim_stage.sv
rtl/rdm_decim_gearbox.sv
rtl/rdm_decim.sv
dv/unit/decim/tb_decim_unit.sv
dv/unit/decim/tb_decim.sv
