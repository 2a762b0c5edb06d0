[tasks]
prove
progress
long_locked in_lock

[options]
prove: mode prove
prove: depth 20
progress: mode bmc
progress: depth 30
long_locked: mode bmc
long_locked: depth 14

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL rdm_pkg.sv rdm_commit.sv rdm_commit_formal.sv --top rdm_commit_formal
progress: read_slang -D FORMAL -D FORMAL_PROGRESS rdm_pkg.sv rdm_commit.sv rdm_commit_formal.sv --top rdm_commit_formal
in_lock: read_slang -D FORMAL -D FORMAL_LOCKED rdm_pkg.sv rdm_commit.sv rdm_commit_formal.sv --top rdm_commit_formal
prep -top rdm_commit_formal
# the samples-left product only times the upstream groups, so it becomes a free value
in_lock: flatten
in_lock: cutpoint rdm_commit_formal/u_dut.samples_r
in_lock: opt_clean

[files]
../../../rtl/rdm_pkg.sv
../../../rtl/rdm_commit.sv
rdm_commit_formal.sv
