rtl/rdm_pkg.sv
rtl/rdm_ictl.sv
dv/unit/ictl/ictl_env.sv
dv/unit/ictl/tb_ictl.sv
