rtl/rdm_pkg.sv
rtl/rdm_commit.sv
dv/formal/commit/rdm_commit_formal.sv
dv/formal/commit/tb_commit_formal.sv
