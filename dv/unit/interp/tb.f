rtl/rdm_pkg.sv
rtl/rdm_interp_coef_pkg.sv
rtl/rdm_interp_branch.sv
rtl/rdm_interp_horner.sv
rtl/rdm_interp.sv
dv/unit/interp/tb_interp_core.sv
dv/unit/interp/tb_interp.sv
