rtl/rdm_pkg.sv
rtl/rdm_regs_pkg.sv
rtl/rdm_ram_1p.sv
rtl/rdm_regs_counters.sv
rtl/rdm_regs_events.sv
rtl/rdm_regs_capture.sv
rtl/rdm_regs.sv
dv/unit/regs/rdm_regs_map_pkg.sv
dv/unit/regs/rdm_regs_bench.sv
dv/unit/regs/rdm_regs_tb.sv
dv/unit/regs/rdm_regs_map.c
