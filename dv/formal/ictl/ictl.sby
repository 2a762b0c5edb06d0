[tasks]
lanes4 place
long_lanes16 place
wsum4 wsum
long_wsum16 wsum

[options]
mode prove
depth 4

[engines]
place: smtbmc bitwuzla
wsum: smtbmc yices

[script]
lanes4: read_slang -D FORMAL rdm_pkg.sv rdm_ictl.sv rdm_ictl_formal.sv --top rdm_ictl_formal
long_lanes16: read_slang -D FORMAL -G LANES=16 rdm_pkg.sv rdm_ictl.sv rdm_ictl_formal.sv --top rdm_ictl_formal
wsum4: read_slang -D FORMAL -D FORMAL_WSUM rdm_pkg.sv rdm_ictl.sv rdm_ictl_formal.sv --top rdm_ictl_formal
long_wsum16: read_slang -D FORMAL -D FORMAL_WSUM -G LANES=16 rdm_pkg.sv rdm_ictl.sv rdm_ictl_formal.sv --top rdm_ictl_formal
prep -top rdm_ictl_formal
# the window sum takes the placement as free inputs, whose count the placement tasks bound
wsum: flatten
wsum: cutpoint rdm_ictl_formal/u_dut.o_count rdm_ictl_formal/u_dut.o_place_valid
wsum: opt_clean

[files]
../../../rtl/rdm_pkg.sv
../../../rtl/rdm_ictl.sv
rdm_ictl_formal.sv
