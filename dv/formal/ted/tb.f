rtl/rdm_pkg.sv
rtl/rdm_ted.sv
dv/formal/ted/rdm_ted_formal.sv
dv/formal/ted/tb_ted_formal.sv
