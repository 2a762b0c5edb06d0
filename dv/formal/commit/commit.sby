[tasks]
prove
progress
reach in_lock
long_locked in_lock

[options]
prove: mode prove
prove: depth 20
progress: mode bmc
progress: depth 30
# The in-lock tasks set every upstream latency to 0, which leaves LEAD at 5 * LANES strobes,
# so that a commit requested in the first clock after reset reaches its switch, its ted
# strobe and done by clock 10 (the reach task covers each). At the shipped latencies the
# switch lies at least 63 clocks after the start, beyond any depth that the solver reaches.
# The latencies set only LEAD and the upstream thresholds, whose samples-left input is a
# free value here.
reach: mode cover
reach: depth 11
long_locked: mode bmc
long_locked: depth 10

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL rdm_pkg.sv rdm_commit.sv rdm_commit_formal.sv --top rdm_commit_formal
progress: read_slang -D FORMAL -D FORMAL_PROGRESS rdm_pkg.sv rdm_commit.sv rdm_commit_formal.sv --top rdm_commit_formal
in_lock: read_slang -D FORMAL -D FORMAL_LOCKED -G FRONT_LAT=0 -G DECIM_BASE_LAT=0 -G DECIM_STAGE_LAT=0 -G DEROT_LAT=0 -G MFILT_LAT=0 rdm_pkg.sv rdm_commit.sv rdm_commit_formal.sv --top rdm_commit_formal
prep -top rdm_commit_formal
# the samples-left product only times the upstream groups, so it becomes a free value
in_lock: flatten
in_lock: cutpoint rdm_commit_formal/u_dut.samples_r
in_lock: opt_clean

[files]
../../../rtl/rdm_pkg.sv
../../../rtl/rdm_commit.sv
rdm_commit_formal.sv
