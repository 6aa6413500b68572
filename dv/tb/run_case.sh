#!/bin/sh
# =============================================================================
# run_case.sh : run one testbench simulation and judge its log
# =============================================================================
# Usage: run_case.sh LOG COMMAND [ARGS...]
# The run passes only with exit status 0, a final "TB PASS" line and no
# error message in the log. Verilator under an error limit reports a failed
# assertion and still exits 0, so the log is searched as well.

log=$1
shift
mkdir -p "$(dirname "$log")"

"$@" >"$log" 2>&1
status=$?

summary=$(grep '^TB \(PASS\|FAIL\)' "$log" | tail -n 1)
[ -n "$summary" ] || summary="TB FAIL no summary line"
echo "$summary"
grep '^RESET ' "$log"

errors=$(grep -c '%Error\|%Fatal\|^ERROR' "$log")

if [ "$status" -ne 0 ] || [ "${summary#TB PASS}" = "$summary" ] || [ "$errors" -ne 0 ]; then
    grep -m 8 -i 'error\|fatal' "$log" | sed 's/^/    /'
    echo "    exit status $status, $errors error lines, log $log"
    exit 1
fi
exit 0
