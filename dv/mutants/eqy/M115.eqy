# gold/ and gate/ are links to the tree and to its mutated copy
# The age register is left unmatched. Counted down from zero it wraps to 15 and reaches the
# ready value 8 after the same eight clocks as the original count, which induction over 20
# clocks shows.
[gold]
read_slang -D SYNTHESIS gold/rtl/rdm_pkg.sv gold/rtl/rdm_eq_pkg.sv gold/rtl/rdm_regs_pkg.sv gold/rtl/rdm_demap_apsk_pkg.sv gold/rtl/rdm_carrier_track_pkg.sv gold/rtl/rdm_decim_coef_pkg.sv gold/rtl/rdm_demap_sync_pkg.sv gold/rtl/rdm_carrier_pkg.sv gold/rtl/rdm_derot_table_pkg.sv gold/rtl/rdm_interp_coef_pkg.sv gold/rtl/rdm_demap_recip_pkg.sv gold/rtl/rdm_carrier_tag_start.sv --top rdm_carrier_tag_start
prep -top rdm_carrier_tag_start
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/rdm_pkg.sv gate/rtl/rdm_eq_pkg.sv gate/rtl/rdm_regs_pkg.sv gate/rtl/rdm_demap_apsk_pkg.sv gate/rtl/rdm_carrier_track_pkg.sv gate/rtl/rdm_decim_coef_pkg.sv gate/rtl/rdm_demap_sync_pkg.sv gate/rtl/rdm_carrier_pkg.sv gate/rtl/rdm_derot_table_pkg.sv gate/rtl/rdm_interp_coef_pkg.sv gate/rtl/rdm_demap_recip_pkg.sv gate/rtl/rdm_carrier_tag_start.sv --top rdm_carrier_tag_start
prep -top rdm_carrier_tag_start
memory_map

[match rdm_carrier_tag_start]
gold-nomatch frame_age_r
gate-nomatch frame_age_r

[strategy sat]
use sat
depth 20

[strategy sby]
use sby
depth 20
engine smtbmc bitwuzla
