#!/bin/sh
# ============================================================================
# synth.sh : run synth.tcl in gatesyn and judge its log
# ============================================================================

# The SYN_* variables come from the Makefile. The run fails where gatesyn
# passed over a constraint (SDC-*), or where its estimate of the layout
# (FLOW-040) misses the clock or cannot be read. The estimate, the latest path
# behind it (FLOW-046) and the spare time of a build for speed (FLOW-041) are
# added to the summary. A build at a given clock spends its slack on area, so
# a unit that meets shows only a few picoseconds to spare. A run whose only
# fault is an estimate that misses the clock exits 2, so that the layout can
# still take its netlist and judge the timing itself.

: "${SYN:=gatesyn}"
missed_only=0
: "${SYN_OUT:?SYN_OUT is not set}"

log=$SYN_OUT/synth.log
summary=$SYN_OUT/summary.txt

mkdir -p "$SYN_OUT"
rm -f "$summary"
"$SYN" "$(dirname "$0")/synth.tcl" > "$log" 2>&1
status=$?

add() {
  printf '%-16s %s\n' "$1" "$2" >> "$summary"
}

if [ -f "$summary" ]; then
  note=$(grep '\[FLOW-040\]' "$log")
  met=$(echo "$note" | sed -n 's/.* is met with \([0-9][0-9]*\) ps to spare.*/\1/p')
  missed=$(echo "$note" | sed -n 's/.* is missed by \([0-9][0-9]*\) ps.*/\1/p')
  if [ -n "$met" ]; then
    add clock_slack "$met"
  elif [ -n "$missed" ]; then
    add clock_slack "-$missed"
    echo "synth: the estimate of the layout misses the clock by $missed ps" >> "$log"
    if [ $status -eq 0 ]; then
      missed_only=1
    fi
    status=1
  else
    add clock_slack unknown
    echo "synth: no slack could be read from FLOW-040" >> "$log"
    status=1
  fi

  latest=$(sed -n 's/.*\[FLOW-046\] the latest path runs from \([^ ]*\) to \([^ ,;]*\).*/\1 \2/p' "$log")
  latest=${latest:-not_given not_given}
  add latest_from "${latest% *}"
  add latest_to "${latest#* }"

  spare=$(sed -n 's/.*\[FLOW-041\].*would have some \([0-9][0-9]*\) ps to spare.*/\1/p' "$log")
  add speed_spare "${spare:-not_given}"
fi

if grep -q '\[SDC-[0-9]*\]' "$log"; then
  echo "synth: the constraints did not apply in full" >> "$log"
  status=1
  missed_only=0
fi

if [ $status -ne 0 ] && [ $missed_only -eq 1 ]; then
  status=2
fi

exit $status
