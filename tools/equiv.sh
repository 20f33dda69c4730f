#!/bin/sh
# ============================================================================
# equiv.sh : eqcheck proofs of netlists against the RTL
# ============================================================================

# An argument NAME=NETLIST is proved against the RTL, with the stages of its
# synthesis as hints, and NAME=NETLIST,GOLDEN against another netlist,
# register by register. eqcheck refuses inputs in its working folder and paths
# through a symbolic link, so each proof runs in a folder of its own with
# every input copied into in/ below it.

: "${EQUIV:=eqcheck}"
: "${EQUIV_REF:=gatesyn ref}"
: "${EQUIV_OUT:?EQUIV_OUT is not set}"
: "${EQUIV_TOP:?EQUIV_TOP is not set}"
: "${EQUIV_FILELIST:?EQUIV_FILELIST is not set}"
: "${EQUIV_LIBS:?EQUIV_LIBS is not set}"
: "${EQUIV_STAGES:?EQUIV_STAGES is not set}"
: "${EQUIV_CLOCKS:=clk}"
: "${EQUIV_INCDIRS:=}"
: "${EQUIV_BUDGET:=3600}"
: "${EQUIV_THREADS:=2}"

root=$(pwd -P)
tools=$(cd "$(dirname "$0")" && pwd -P)
status=0

say() {
  echo "equiv: $*"
  echo "$*" >> "$out/summary.txt"
}

absolute() {
  case $1 in
    /*) echo "$1" ;;
    *) echo "$root/$1" ;;
  esac
}

quoted_list() {
  printf '['
  separator=
  for word in "$@"; do
    printf "%s'%s'" "$separator" "$word"
    separator=', '
  done
  printf ']'
}

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

mkdir -p "$EQUIV_OUT"
out=$(cd "$EQUIV_OUT" && pwd -P)
rm -f "$out/summary.txt"

if [ $# -eq 0 ]; then
  say "no netlist to prove"
  exit 1
fi

missing=0
for path in "$EQUIV_FILELIST" $EQUIV_LIBS "$EQUIV_STAGES/hints.lec" $EQUIV_INCDIRS; do
  if [ ! -e "$path" ]; then
    say "missing $path"
    missing=1
  fi
done
for pair in "$@"; do
  for netlist in $(echo "${pair#*=}" | tr ',' ' '); do
    if [ ! -f "$netlist" ]; then
      say "${pair%%=*}: missing $netlist"
      missing=1
    fi
  done
done
[ $missing -eq 0 ] || exit 1

libs=
for lib in $EQUIV_LIBS; do
  libs="$libs $(absolute "$lib")"
done

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------

# Read exactly as synthesis reads the design, which defines SYNTHESIS itself
reference=$out/reference
rm -rf "$reference"
mkdir -p "$reference"
ref_words="--top $EQUIV_TOP"
for lib in $libs; do
  ref_words="$ref_words --lib $lib"
done
for folder in $EQUIV_INCDIRS; do
  ref_words="$ref_words -I $folder"
done
start=$(date +%s)
# shellcheck disable=SC2086
$EQUIV_REF $ref_words -o "$reference/ref.v" --findings "$reference/findings.txt" \
    -f "$EQUIV_FILELIST" > "$reference/ref.log" 2>&1
ref_status=$?
ref_seconds=$(( $(date +%s) - start ))
if [ $ref_status -ne 0 ] || [ ! -f "$reference/ref.v" ] || [ ! -f "$reference/ref.v.boxes" ]; then
  say "reference of the RTL failed (exit $ref_status), see $reference/ref.log"
  exit 1
fi

# Findings that let a value of the RTL stay open
open_kinds=$(awk '$1 ~ /^(x|z|undriven|latch|full_case|parallel_case|stop)$/ { print $1 }' \
    "$reference/findings.txt" | sort | uniq -c | awk '{ printf "%s%s %s", (NR > 1 ? ", " : ""), $1, $2 }')
say "reference of the RTL written in ${ref_seconds} s, open values: ${open_kinds:-none}"

# Cells that the libraries lack, such as fill and taps, are dropped by eqcheck
# where they have no connection and refused where they have one.
cell_names=$out/library_cells.txt
for lib in $libs; do
  gzip -cdf "$lib"
done | sed -n 's/^[[:space:]]*cell[[:space:]]*([[:space:]]*"\{0,1\}\([^")[:space:]]*\).*/\1/p' \
    | sort -u > "$cell_names"

# Instances of library cells, or of cells outside the libraries
count_cells() {
  awk -v side="$1" 'NR == FNR { known[$1] = 1; next }
      $1 ~ /^[A-Za-z_][A-Za-z0-9_]*$/ && $2 != "" && $0 ~ /\(/ &&
      $1 !~ /^(module|input|output|inout|wire|reg|assign|endmodule|supply0|supply1)$/ {
        if (($1 in known) == (side == "inside")) count++
      }
      END { print count + 0 }' "$cell_names" "$2"
}

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

for pair in "$@"; do
  name=${pair%%=*}
  netlists=${pair#*=}
  netlist=$(absolute "${netlists%%,*}")
  golden=
  if [ "$netlists" != "${netlists%%,*}" ]; then
    golden=$(absolute "${netlists#*,}")
  fi
  work=$out/$name
  rm -rf "$work"
  mkdir -p "$work/in"
  cp "$netlist" "$work/in/net.v"
  if [ -n "$golden" ]; then
    cp "$golden" "$work/in/golden.v"
    against="the netlist ${netlists#*,}"
  else
    cp "$reference/ref.v" "$reference/ref.v.boxes" "$work/in/"
    cp -R "$EQUIV_STAGES" "$work/in/stages"
    against="the RTL"
  fi

  physical=$(count_cells outside "$work/in/net.v")
  cells=$(count_cells inside "$work/in/net.v")
  golden_physical=0
  if [ -n "$golden" ]; then
    golden_physical=$(count_cells outside "$work/in/golden.v")
  fi

  {
    if [ -n "$golden" ]; then
      echo "input_paths: ['in/golden.v', 'in/net.v']"
      echo "registers: paired"
    else
      echo "input_paths:"
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"
      echo "  - ['in/net.v', 'in/ref.v.boxes']"
      echo "mode: replace"
      echo "golden_x: free"
      echo "coarse_cells: true"
      echo "hints: ['in/stages']"
    fi
    echo "verilog_design1_top: '$EQUIV_TOP'"
    echo "verilog_design2_top: '$EQUIV_TOP'"
    # shellcheck disable=SC2086
    echo "liberty_files: $(quoted_list $libs)"
    # shellcheck disable=SC2086
    echo "clock: $(quoted_list $EQUIV_CLOCKS)"
    echo "budget_wall_s: $EQUIV_BUDGET"
    echo "threads: $EQUIV_THREADS"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
  } > "$work/job.yaml"

  # The outer limit only catches a run that overstays its own budget
  start=$(date +%s)
  (cd "$work" && timeout $((EQUIV_BUDGET + 600)) $EQUIV --config job.yaml > run.log 2>&1)
  run_status=$?
  seconds=$(( $(date +%s) - start ))

  judgement=$(python3 "$tools/equiv_report.py" "$work/report.json" "$run_status" \
      "$golden_physical" "$physical")
  judge_status=$?
  if [ $judge_status -eq 0 ]; then
    say "$name: equal to $against, $cells cells, $physical without function, $judgement, ${seconds} s"
  else
    say "$name: FAIL, $judgement, ${seconds} s, see $work/run.log"
    status=1
  fi
done

exit $status
