#!/bin/sh
# ============================================================================
# run_model.sh : run one verifier and judge its log
# ============================================================================

# usage: run_model.sh pass|fail SECONDS VERIFIER LOG
# A run with a rule taken out must end on an error trace (mode fail). A
# time-out, a crash or a log without a verdict fails in both modes.

set -u

mode=$1
limit=$2
verifier=$3
log=$4
name=$(basename "$verifier")

start=$(date +%s)
timeout "$limit" "$verifier" > "$log" 2>&1
rc=$?
wall=$(( $(date +%s) - start ))

if [ $rc -eq 124 ]; then
    echo "$name: FAILED, no verdict within $limit s"
    exit 1
fi

explored=$(sed -n 's/^[[:space:]]*\([0-9]* states, [0-9]* rules fired in [0-9]*s\)\.$/\1/p' "$log" | tail -n 1)
error=$(sed -n '/error trace for the error/{n;n;p;q;}' "$log" | sed 's/^[[:space:]]*//')
missed=$(grep 'not hit' "$log" | sed 's/^[[:space:]]*//')

case $mode in
pass)
    if [ $rc -eq 0 ] && grep -q 'No error found' "$log" && [ -n "$explored" ]; then
        echo "$name: passed, $explored, $wall s wall"
        exit 0
    fi
    echo "$name: FAILED (exit $rc) ${error:-$missed}"
    exit 1
    ;;
fail)
    if [ $rc -eq 1 ] && [ -n "$error" ]; then
        echo "$name: counterexample as expected, $error"
        exit 0
    fi
    echo "$name: FAILED, the model holds without the rule (exit $rc)"
    exit 1
    ;;
esac

echo "run_model.sh: unknown mode $mode" >&2
exit 2
