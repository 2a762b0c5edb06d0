# gold/ and gate/ are links to the tree and to its mutated copy
# the macro build at 300 words of 100 bits, two rows of 256x256 macros with 156 padding bits
[gold]
read_slang -D SYNTHESIS -D RDM_ASAP7 --empty-blackboxes -G DEPTH=300 -G WIDTH=100 gold/dv/mutants/eqy/fakeram_blackbox.sv gold/rtl/rdm_ram_1p.sv --top rdm_ram_1p
prep -top rdm_ram_1p

[gate]
read_slang -D SYNTHESIS -D RDM_ASAP7 --empty-blackboxes -G DEPTH=300 -G WIDTH=100 gold/dv/mutants/eqy/fakeram_blackbox.sv gate/rtl/rdm_ram_1p.sv --top rdm_ram_1p
prep -top rdm_ram_1p

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
