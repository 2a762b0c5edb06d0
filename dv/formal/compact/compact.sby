[tasks]
telemetry
gateway

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
telemetry: read_slang -D FORMAL rdm_pkg.sv rdm_compact.sv rdm_compact_formal.sv --top rdm_compact_formal
gateway: read_slang -D FORMAL -G LANES=16 -G WORD_PTS=16 rdm_pkg.sv rdm_compact.sv rdm_compact_formal.sv --top rdm_compact_formal
prep -top rdm_compact_formal

[files]
../../../rtl/rdm_pkg.sv
../../../rtl/rdm_compact.sv
rdm_compact_formal.sv
