rtl/rdm_ram_1p.sv
dv/unit/ram/rdm_ram_check.sv
dv/unit/ram/rdm_ram_tb.sv
