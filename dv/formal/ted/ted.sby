[tasks]
lanes4
lanes16

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
lanes4: read_slang -D FORMAL rdm_pkg.sv rdm_ted.sv rdm_ted_formal.sv --top rdm_ted_formal
lanes16: read_slang -D FORMAL -G LANES=16 rdm_pkg.sv rdm_ted.sv rdm_ted_formal.sv --top rdm_ted_formal
prep -top rdm_ted_formal
# the detector output enters the loop filter as free gain products
flatten
cutpoint rdm_ted_formal/u_dut.kp_prod6_r rdm_ted_formal/u_dut.ki_prod6_r
opt_clean

[files]
../../../rtl/rdm_pkg.sv
../../../rtl/rdm_ted.sv
rdm_ted_formal.sv
