#!/bin/sh
# =============================================================================
# run_cmap_cov.sh : one coverage run of the clutter map
# =============================================================================
# Usage: run_cmap_cov.sh OUT NAME KIND CASE_OR_BINARY SEED [PLUSARGS...]
# KIND is "case" for a chained case, judged by the clutter map checker, or
# "unit" for a unit testbench binary.

out=$1
name=$2
kind=$3
target=$4
seed=$5
shift 5

if [ "$kind" = case ]; then
    inst=$(awk '$1 == "instances" { print $2 }' "$target/params.txt" 2>/dev/null)
    plus="+case=$target +seed=$seed +log=$out/logs/$name.events +verilator+seed+$seed"
    if awk '$1 == "OPT" && $2 == "random_init" && $3 == 1 { found = 1 } END { exit !found }' \
        "$target"/cmap*.txt 2>/dev/null; then
        plus="$plus +verilator+rand+reset+2"
    fi
    binary=$out/vl${inst:-1}/Vtb_cmap
else
    binary=$target
    plus="+verilator+seed+$seed +verilator+rand+reset+2"
fi

# shellcheck disable=SC2086
result=$(dv/tb/run_case.sh "$out/logs/$name.log" "$binary" $plus "$@" \
    +verilator+error+limit+20 +verilator+coverage+file+"$out/runs/$name.dat")
status=$?
if [ $status -eq 0 ] && [ "$kind" = case ]; then
    result=$(${PYTHON:-python3} dv/cmap/cmap_check.py "$target" "$out/logs/$name.events" 2>&1) ||
        status=1
fi
printf '%-36s %s\n' "$name" "$(echo "$result" | head -n 1)"
# A failed run counts for no coverage.
if [ $status -ne 0 ]; then
    rm -f "$out/runs/$name.dat"
    echo "$name" >>"$out/failed.txt"
fi
exit 0
