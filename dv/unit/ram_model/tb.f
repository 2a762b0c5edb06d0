rtl/rdm_ram_1p.sv
dv/unit/ram/rdm_ram_check.sv
dv/unit/ram_model/rdm_ram_scramble_check.sv
dv/unit/ram_model/rdm_ram_model_tb.sv
