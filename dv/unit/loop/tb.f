rtl/rdm_pkg.sv
rtl/rdm_ictl.sv
rtl/rdm_ted.sv
dv/unit/loop/loop_inst.sv
dv/unit/loop/loop_pair.sv
dv/unit/loop/tb_loop.sv
