[tasks]
lanes4 place
long_lanes16 place
wsum4 wsum
long_wsum16 wsum

[options]
lanes4: mode prove
lanes4: depth 4
wsum: mode prove
wsum: depth 4
# At 16 lanes the placement is bounded to 7 clocks, because k-induction did not decide
# within 30 minutes. Reset holds clocks 0 to 2, the first vector is held in clock 3 and
# placed empty in clock 4, and clock 5 places the first instants from tau = 0 with any
# clamped step from 1.0 to 2.5, which covers every count from 7 to 16 and the wrap into
# the next vector. Clock 6 checks those instants at the outputs and places the next vector
# from the tau that the first one left, where a rate switch requested in clock 3 can apply
# at any instant. Later vectors and the rejoin after a dropout are proved only by the
# 4-lane task.
long_lanes16: mode bmc
long_lanes16: depth 7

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
