rtl/rdm_pkg.sv
rtl/rdm_ram_1p.sv
rtl/rdm_obuf.sv
dv/unit/obuf/tb_obuf_model.sv
dv/unit/obuf/tb_obuf.sv
