[tasks]
bmc
pads
wrap
banks
progress

[options]
mode bmc
bmc: depth 16
pads: depth 14
wrap: depth 14
banks: depth 14
progress: depth 22

[engines]
abc bmc3

[script]
bmc: read_slang -D FORMAL rdm_pkg.sv rdm_ram_1p.sv rdm_obuf.sv rdm_obuf_formal.sv --top rdm_obuf_formal
pads: read_slang -D FORMAL -G PADS=1 rdm_pkg.sv rdm_ram_1p.sv rdm_obuf.sv rdm_obuf_formal.sv --top rdm_obuf_formal
wrap: read_slang -D FORMAL -G PADS=1 -G ROWS=3 rdm_pkg.sv rdm_ram_1p.sv rdm_obuf.sv rdm_obuf_formal.sv --top rdm_obuf_formal
banks: read_slang -D FORMAL -G PADS=1 -G ROWS=3 -G BANK_ROWS=2 rdm_pkg.sv rdm_ram_1p.sv rdm_obuf.sv rdm_obuf_formal.sv --top rdm_obuf_formal
progress: read_slang -D FORMAL -D FORMAL_PROGRESS rdm_pkg.sv rdm_ram_1p.sv rdm_obuf.sv rdm_obuf_formal.sv --top rdm_obuf_formal
prep -top rdm_obuf_formal
# the read-data scrambler of the RAM model becomes a free input
cutpoint rdm_obuf_formal/c:*noise_r
opt_clean

[files]
../../../rtl/rdm_pkg.sv
../../../rtl/rdm_ram_1p.sv
../../../rtl/rdm_obuf.sv
rdm_obuf_formal.sv
