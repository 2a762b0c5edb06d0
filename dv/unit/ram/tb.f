+define+RDM_ASAP7
rtl/rdm_ram_1p.sv
dv/unit/ram/fakeram7_64x256.sv
dv/unit/ram/fakeram7_256x256.sv
dv/unit/ram/fakeram7_256x32.sv
dv/unit/ram/fakeram7_256x34.sv
dv/unit/ram/fakeram7_2048x39.sv
dv/unit/ram/rdm_ram_check.sv
dv/unit/ram/rdm_ram_tb.sv
