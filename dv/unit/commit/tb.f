rtl/rdm_pkg.sv
rtl/rdm_dropout.sv
rtl/rdm_commit.sv
dv/unit/commit/tb_commit.sv
