rtl/rdm_pkg.sv
rtl/rdm_ictl.sv
dv/formal/ictl/rdm_ictl_formal.sv
dv/formal/ictl/tb_ictl_formal.sv
