rtl/rdm_pkg.sv
rtl/rdm_compact.sv
dv/unit/compact/tb_compact_core.sv
dv/unit/compact/tb_compact.sv
