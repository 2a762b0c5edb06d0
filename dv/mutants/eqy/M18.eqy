# gold/ and gate/ are links to the tree and to its mutated copy
[gold]
read_slang -D SYNTHESIS gold/rtl/rdm_pkg.sv gold/rtl/rdm_eq_pkg.sv gold/rtl/rdm_regs_pkg.sv gold/rtl/rdm_demap_apsk_pkg.sv gold/rtl/rdm_carrier_track_pkg.sv gold/rtl/rdm_decim_coef_pkg.sv gold/rtl/rdm_demap_sync_pkg.sv gold/rtl/rdm_carrier_pkg.sv gold/rtl/rdm_derot_table_pkg.sv gold/rtl/rdm_interp_coef_pkg.sv gold/rtl/rdm_demap_recip_pkg.sv gold/rtl/rdm_demap_mer.sv --top rdm_demap_mer
prep -top rdm_demap_mer

[gate]
read_slang -D SYNTHESIS gate/rtl/rdm_pkg.sv gate/rtl/rdm_eq_pkg.sv gate/rtl/rdm_regs_pkg.sv gate/rtl/rdm_demap_apsk_pkg.sv gate/rtl/rdm_carrier_track_pkg.sv gate/rtl/rdm_decim_coef_pkg.sv gate/rtl/rdm_demap_sync_pkg.sv gate/rtl/rdm_carrier_pkg.sv gate/rtl/rdm_derot_table_pkg.sv gate/rtl/rdm_interp_coef_pkg.sv gate/rtl/rdm_demap_recip_pkg.sv gate/rtl/rdm_demap_mer.sv --top rdm_demap_mer
prep -top rdm_demap_mer

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
