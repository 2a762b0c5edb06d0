rtl/rdm_pkg.sv
rtl/rdm_ram_1p.sv
rtl/rdm_obuf.sv
dv/formal/obuf/rdm_obuf_formal.sv
dv/formal/obuf/tb_obuf_formal.sv
