#!/usr/bin/env bash
# Equivalence proof of one build's routed netlist against its RTL.
# Usage: tools/pnr_equiv.sh large|small BUILDDIR NETLIST
# BUILDDIR is the build's folder of make pnr, whose equiv/in/stages holds the
# inner stages of its synthesis.
set -euo pipefail

build=${1:?build name}
out=${2:?build folder}
netlist=${3:?routed netlist}
: "${PDK_ROOT:?PDK_ROOT must point at the PDK installation}"

kit=$PDK_ROOT/ihp-sg13g2/libs.ref
top=gb_ttc_$build
work=$out/equiv
cell_lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# eqcheck refuses inputs in its working folder, so they go one folder below
test -d "$work/in/stages" || { echo "$work/in/stages is missing; run the synthesis of make pnr first"; exit 1; }
test -f "$netlist" || { echo "$netlist is missing"; exit 1; }
cp "$netlist" "$work/in/routed.v"
rm -f "$work/report.json" "$work/equiv.log"

# The SRAM macros are library cells without a function, so both sides keep
# them as boxes and the proof compares them at their pins.
macros=$(grep -oE '^\s*RM_IHPSG13_[A-Za-z0-9_]+' "$netlist" | sort -u)
test -n "$macros" || { echo "no SRAM macro in $netlist"; exit 1; }
libs=("$cell_lib")
for macro in $macros; do
  libs+=("$kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib")
done

lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
gatesyn ref --top "$top" "${lib_args[@]}" -D GB_SRAM_MACROS -F "rtl/$top.f" \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" > "$work/ref.log" 2>&1 ||
  { tail -20 "$work/ref.log"; echo "reference of $top failed"; exit 1; }

# An x in the reference may take any value where the findings name one.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'equiv.log'
threads: ${EQUIV_THREADS:-4}
budget_wall_s: ${EQUIV_WALL_S:-3600}
JOB

# eqcheck refuses a path through a symbolic link, so it runs in the real folder
start=$(date +%s)
status=0
(cd "$(realpath "$work")" && eqcheck --config job.yaml) > "$work/eqcheck.out" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
tail -5 "$work/eqcheck.out"
case $status in
  0) echo "equivalence of $top: proved in $seconds s (golden_x $golden_x)" ;;
  1) echo "equivalence of $top: NOT equivalent after $seconds s"; exit 1 ;;
  2) echo "equivalence of $top: no answer after $seconds s"; exit 1 ;;
  *) echo "equivalence of $top: eqcheck could not run (exit $status)"; exit 1 ;;
esac
