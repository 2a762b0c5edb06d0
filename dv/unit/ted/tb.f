rtl/rdm_pkg.sv
rtl/rdm_ted.sv
dv/unit/ted/ted_env.sv
dv/unit/ted/tb_ted.sv
