rtl/rdm_pkg.sv
rtl/rdm_demap_recip_pkg.sv
rtl/rdm_demap_apsk_pkg.sv
rtl/rdm_slicer.sv
rtl/rdm_demap_metric.sv
rtl/rdm_demap_mer.sv
rtl/rdm_demap_llr.sv
rtl/rdm_demap_side.sv
rtl/rdm_demap.sv
dv/unit/demap/tb_demap_model.sv
dv/unit/demap/tb_demap.sv
