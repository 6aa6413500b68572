#!/bin/sh
# =============================================================================
# run_cov.sh : one coverage run of the top-level testbench
# =============================================================================
# Usage: run_cov.sh OUT NAME CASE_DIR TEST SEED [random]
# Picks the build for the case's instance count, writes OUT/runs/NAME.dat
# and judges the log as the top-level tests do.

out=$1
name=$2
case_dir=$3
test=$4
seed=$5
random=$6

inst=$(awk '$1 == "instances" { print $2 }' "$case_dir/params.txt")
plus="+case=$case_dir +seed=$seed +test=$test +verilator+seed+$seed +verilator+error+limit+20"
[ -n "$random" ] && plus="$plus +verilator+rand+reset+2"

# The verdict is printed in one piece, because runs go in parallel.
# shellcheck disable=SC2086
result=$(dv/tb/run_case.sh "$out/logs/$name.log" "$out/vl$inst/Vtb" $plus \
    +verilator+coverage+file+"$out/runs/$name.dat")
status=$?
printf '%-24s %s\n' "$name" "$result"
[ $status -eq 0 ] || echo "$name" >>"$out/failed.txt"
exit 0
