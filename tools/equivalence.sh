#!/usr/bin/env bash
# Equivalence of a netlist with its RTL, by gatesyn ref and eqcheck
#
#   tools/equivalence.sh TOP FILE_LIST NETLIST HINTS WORK_DIR BUDGET_S CLOCKS [NAME=VALUE ..]
#
# HINTS is the stage folder of the synthesis that wrote NETLIST, or - for none.
# CLOCKS is a comma-separated list. The libraries are the slow ones that
# syn/settings.mk exports. EQ_THREADS (2) and EQ_MEMORY_GB (10) bound the run.
# Only exit 0 of eqcheck passes.

set -euo pipefail

if [ $# -lt 7 ]; then
  echo "usage: $0 TOP FILE_LIST NETLIST HINTS WORK_DIR BUDGET_S CLOCKS [NAME=VALUE ..]" >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
hints=$4
work=$5
budget=$6
clocks=$7
shift 7

for name in SLOW_LIB_FILES ADDITIONAL_SLOW_LIBS; do
  if [ -z "${!name:-}" ]; then
    echo "ERROR: $name is not set" >&2
    exit 2
  fi
done
if [ ! -f "$netlist" ]; then
  echo "ERROR: no netlist $netlist" >&2
  exit 2
fi
if [ "$hints" != - ] && [ ! -d "$hints" ]; then
  echo "ERROR: no stage folder $hints" >&2
  exit 2
fi

# eqcheck refuses a path through a link and inputs in its own folder, so the
# job runs in the real folder and every input is copied one level below it
mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in" "$work/job.yaml" "$work/report.json" "$work/eqcheck.log"
mkdir "$work/in"
cp -L "$netlist" "$work/in/netlist.v"
hint_line=
if [ "$hints" != - ]; then
  cp -rL "$hints" "$work/in/stages"
  hint_line="hints: ['in/stages']"
fi

libs=()
for lib in $SLOW_LIB_FILES $ADDITIONAL_SLOW_LIBS; do
  libs+=(--lib "$lib")
done
params=()
for param in "$@"; do
  params+=(-G "$param")
done

# Reference: the RTL as word-level cells, macros as library cells
start=$SECONDS
gatesyn ref --top "$top" "${libs[@]}" -D SLH_IHP_SRAM "${params[@]}" -f "$file_list" \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings" > "$work/ref.log" 2>&1 \
  || { tail -n 20 "$work/ref.log"; echo "ERROR: the reference was not written"; exit 1; }
echo "reference written in $((SECONDS - start)) s, findings in $work/in/ref.findings:"
awk '{print $1}' "$work/in/ref.findings" | sort | uniq -c | sed 's/^/  /'

# The unique and priority cases of the RTL leave x where no item matches, so
# an x of the reference lets the netlist take any value
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
  golden_x=dont_care
else
  golden_x=free
fi

lib_list=$(for lib in $SLOW_LIB_FILES $ADDITIONAL_SLOW_LIBS; do printf "'%s', " "$lib"; done)
clock_list=$(echo "$clocks" | sed "s/[^,][^,]*/'&'/g; s/,/, /g")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${lib_list%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [$clock_list]"
  [ -n "$hint_line" ] && echo "$hint_line"
  echo "budget_wall_s: $budget"
  echo "budget_rss_gb: ${EQ_MEMORY_GB:-10}"
  echo "threads: ${EQ_THREADS:-2}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} > "$work/job.yaml"

start=$SECONDS
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1 || status=$?
seconds=$((SECONDS - start))
tail -n 30 "$work/run.log"
case $status in
  0) echo "equivalence $top: equal in $seconds s (golden_x: $golden_x)" ;;
  1) echo "ERROR: equivalence $top: not equal after $seconds s, see $work/run.log" ;;
  2) echo "ERROR: equivalence $top: no answer after $seconds s (budget $budget s), see $work/run.log" ;;
  *) echo "ERROR: equivalence $top: eqcheck exit $status after $seconds s, see $work/run.log" ;;
esac
exit $status
