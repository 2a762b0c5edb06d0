#!/usr/bin/env bash
# Sequential equivalence of the metric and its mutated copy, one case per modulation and
# point set. gold/ and gate/ are links to the tree and to its mutated copy.
# Tying i_mod makes every point of the set a constant, so the products of the two copies
# have the same structure and merge in the AIG. The four values of i_mod cover every input,
# so the cases together are a complete proof. The pipeline has no feedback and no reset,
# so the proof from the zero state covers every output after the sixth clock from any state.
set -u
status=0
for apsk in 1 0; do
  for mode in 0 1 2 3; do
    name=apsk${apsk}_mod${mode}
    read_case() {
      echo "read_slang -D SYNTHESIS $1/rtl/rdm_pkg.sv $1/rtl/rdm_demap_apsk_pkg.sv $1/rtl/rdm_demap_metric.sv" \
        "gold/dv/mutants/eqy/M59_case.sv -G HAS_APSK=$apsk -G MODE=$mode --top rdm_demap_metric_case"
      echo "rename rdm_demap_metric_case $1"
    }
    {
      read_case gold
      read_case gate
      cat <<YS
proc
memory
opt -full
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt -full
techmap
opt -fast
dffunmap
aigmap
delete t:\$scopeinfo
opt_clean
setundef -init -zero
write_aiger -zinit $name.aig
YS
    } >"$name.ys"
    if ! yosys -q -l "$name.yosys.log" "$name.ys" >/dev/null 2>&1; then
      echo "$name: the miter did not build"
      status=1
      continue
    fi
    # dprove answers a miter without latches by a combinational check, UNSATISFIABLE when equal
    yosys-abc -c "read_aiger $name.aig; dprove" >"$name.abc.log" 2>&1
    if grep -q '^Networks are equivalent' "$name.abc.log" \
      || { grep -q '^The network has no latches' "$name.abc.log" && grep -q '^UNSATISFIABLE' "$name.abc.log"; }; then
      echo "$name: equivalent"
    else
      echo "$name: not proved, $(grep -m1 'Networks are\|Output .* asserted\|undecided' "$name.abc.log")"
      status=1
    fi
  done
done
exit $status
