#!/bin/sh
# =============================================================================
# run_plx_cov.sh : one coverage run of the plot extractor testbench
# =============================================================================
# Usage: run_plx_cov.sh OUT NAME CASE_DIR TEST SEED INIT SINK
# INIT is "random" or "-", SINK a ready percentage or "-". A chain run is
# judged by the model afterwards, as test-plx does.

out=$1
name=$2
case_dir=$3
test=$4
seed=$5
init=$6
sink=$7

plus="+case=$case_dir +seed=$seed +test=$test +verilator+seed+$seed +verilator+error+limit+20"
[ "$init" = random ] && plus="$plus +verilator+rand+reset+2"
[ "$sink" != - ] && plus="$plus +sink_ready_pct=$sink"

if [ "$test" = chain ]; then
    binary=$out/vl_chain/Vtb_chain
    plus="$plus +chain_log=$out/logs/$name.beats"
else
    size=$(awk '$1 == "plot_max" { print $2 }' "$case_dir/params.txt")
    binary=$out/vl_p${size:-256}/Vtb_plx
fi

# shellcheck disable=SC2086
result=$(dv/tb/run_case.sh "$out/logs/$name.log" "$binary" $plus \
    +verilator+coverage+file+"$out/runs/$name.dat")
status=$?
if [ $status -eq 0 ] && [ "$test" = chain ]; then
    result=$(${PYTHON:-python3} dv/plx/tb/chain_check.py "$out/logs/$name.beats" 2>&1) || status=1
fi
printf '%-36s %s\n' "$name" "$(echo "$result" | head -n 1)"
# A failed run counts for no coverage.
if [ $status -ne 0 ]; then
    rm -f "$out/runs/$name.dat"
    echo "$name" >>"$out/failed.txt"
fi
exit 0
