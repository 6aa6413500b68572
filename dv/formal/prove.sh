#!/bin/sh
# =============================================================================
# prove.sh : run one proof task and print its result line
# =============================================================================
# usage: prove.sh NAME SBY_FILE TASK WORK_DIR
# Only a passing task exits 0. A failure, an error, a timeout and an
# undecided result all exit 1.

name=$1
sby_file=$2
task=$3
work=$4
sby=${SBY:-sby}

mkdir -p "$(dirname "$work")"
start=$(date +%s)
TMPDIR=/tmp "$sby" -f -d "$work" "$sby_file" "$task" >"$work.log" 2>&1
code=$?
seconds=$(( $(date +%s) - start ))

# result and bound
status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
[ -n "$status" ] || status=ERROR
[ $code -eq 0 ] || [ "$status" != PASS ] || status=ERROR
mode=$(sed -n 's/^ *mode  *\([a-z]*\).*/\1/p' "$work/config.sby" 2>/dev/null | head -n 1)
depth=$(sed -n 's/^ *depth  *\([0-9]*\).*/\1/p' "$work/config.sby" 2>/dev/null | head -n 1)
engine=$(sed -n '/^\[engines\]/,/^\[/p' "$work/config.sby" 2>/dev/null | sed -n 2p)
case $mode in
    prove)
        case $engine in
            *pdr*) bound="unbounded (pdr)" ;;
            *)     bound="unbounded (k-induction ${depth:-20})" ;;
        esac ;;
    bmc)   bound="bounded, depth ${depth:-20}" ;;
    cover) bound="cover, depth ${depth:-20}" ;;
    *)     bound="mode unknown" ;;
esac

printf 'formal: %-24s %-6s %-28s %5d s\n' "$name" "$status" "$bound" "$seconds"
if [ "$status" != PASS ]; then
    grep -E "Assert failed|Unreached cover|counterexample|trace|ERROR|TIMEOUT" "$work.log" | head -n 8
    echo "formal: $name log in $work.log"
    exit 1
fi
exit 0
