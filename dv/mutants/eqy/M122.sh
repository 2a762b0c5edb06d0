#!/usr/bin/env bash
# Mutant M122 sets the FLL estimator's block flag p1_block_r in reset, which adds one block to
# the mutated copy's run sum in the second clock after reset. The first block of the next run
# overwrites the sum before any estimate, so the valid and saturation flags stay the same and
# the estimate differs only while it is not valid. rdm_carrier_fll reads the estimate only in
# the clock after its valid (pv_r). Two checks of dv/mutants/eqy/M122_miter.v show this, each on
# an AIG in which both copies start from the same arbitrary state:
#   run   the flags and, when a run is done, the run sums are the same (k-induction with helper
#         invariants over the block pipeline of the original)
#   pipe  17 clocks after any state, a valid estimate follows a run done then, and the
#         estimates of the two copies are the same when their run sums were the same in that
#         clock, even when the CORDIC data, the estimate and the mutated flags start different
#         (unrolled 20 clocks and checked by ABC's iprove)
# Together they make the estimates equal whenever they are valid.
# gold/ and gate/ are links to the tree and to its mutated copy.
set -u
status=0
here=$(cd "$(dirname "$0")" && pwd)
state="run_done acc_re_r acc_im_r"
pipeline="run_open_r blocks_r e1_block_r e1_first_r e1_end_r tree_block_r tree_first_r tree_end_r"
pipeline="$pipeline w1_block_r w1_first_r w1_end_r w2_block_r w2_first_r w2_end_r"
pipeline="$pipeline p1_block_r p1_first_r p1_end_r p2_block_r p2_first_r p2_end_r"
each() {
  local side=$1
  shift
  for name in "$@"; do printf ' %s/%s' "$side" "$name"; done
}
for check in run pipe; do
  if [ "$check" = run ]; then
    define=-DRUN
    untied=""
    exposed="expose$(each gold $state)$(each gate $state)"
  else
    define=
    untied='u_vector\.(x_r|y_r|z_r)|n1_angle_r|o_est|o_sat|p1_block_r|p2_block_r'
    exposed="expose$(each gold run_done)$(each gate run_done)
expose -input$(each gold acc_re_r acc_im_r)$(each gate acc_re_r acc_im_r)"
  fi
  {
    for side in gold gate; do
      echo "read_slang -D SYNTHESIS $side/rtl/rdm_pkg.sv $side/rtl/rdm_carrier_pkg.sv" \
        "$side/rtl/rdm_carrier_cordic.sv $side/rtl/rdm_carrier_fll_est.sv --top rdm_carrier_fll_est"
      echo "rename rdm_carrier_fll_est $side"
    done
    echo "$exposed"
    echo "expose -input$(each gold p2_re_r p2_im_r)$(each gate p2_re_r p2_im_r)"
    echo "expose$(each gold $pipeline)$(each gate p1_block_r p2_block_r)"
    cat <<YS
read_verilog $define gold/dv/mutants/eqy/M122_miter.v
hierarchy -top rdm_fll_est_miter
proc
flatten
opt_clean
memory
opt -full
techmap
opt -fast
dffunmap
aigmap
delete t:\$scopeinfo
opt_clean
write_aiger -zinit -ascii -map $check.map $check.aag
YS
  } >"$check.ys"
  if ! yosys -q -l "$check.yosys.log" "$check.ys" >/dev/null 2>&1 \
    || ! python3 "$here/aig_tie_init.py" "$check.aag" "$check.map" "$check.tied.aag" "$untied" \
    || ! yosys -q -p "read_aiger -module_name $check $check.tied.aag; write_aiger -zinit $check.aig" \
      >"$check.convert.log" 2>&1; then
    echo "$check: the miter did not build"
    status=1
    continue
  fi
  if [ "$check" = run ]; then
    yosys-abc -c "read_aiger $check.aig; print_stats; dprove -v" >"$check.abc.log" 2>&1
    proved='^Networks are equivalent'
  else
    # the check falls in clock 17 only, so 20 clocks unrolled from any state are a whole proof
    yosys-abc -c "read_aiger $check.aig; print_stats; frames -F 20 -i; orpos; strash; print_stats; iprove -v" \
      >"$check.abc.log" 2>&1
    proved='^UNSATISFIABLE'
  fi
  if grep -q "$proved" "$check.abc.log"; then
    echo "$check: proved"
  else
    echo "$check: not proved, $(grep -m1 'Networks are\|Output .* asserted\|SATISFIABLE\|UNDECIDED' "$check.abc.log")"
    status=1
  fi
done
exit $status
