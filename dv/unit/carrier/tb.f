rtl/rdm_pkg.sv
rtl/rdm_carrier_pkg.sv
rtl/rdm_ram_1p.sv
rtl/rdm_carrier_recip.sv
rtl/rdm_carrier_slope.sv
rtl/rdm_carrier_cordic.sv
rtl/rdm_carrier_tag.sv
rtl/rdm_carrier_ref.sv
rtl/rdm_carrier_ff.sv
dv/unit/carrier/tb_carrier.sv
