#!/usr/bin/env bash
# Equivalence proof of one build's routed netlist against its RTL, in two
# steps: the RTL against the synthesized netlist, guided by the inner stages
# of synthesis, and the synthesized netlist against the routed one, register
# by register.
# Usage: tools/pnr_equiv.sh large|small BUILDDIR ROUTED
# BUILDDIR is the build's folder of make pnr, with the netlist in synth/ and
# the inner stages in equiv/in/stages. EQUIV_STEPS can name one of the two
# proofs, rtl_synth or synth_routed, to run it alone.
set -euo pipefail

build=${1:?build name}
out=${2:?build folder}
routed=${3:?routed netlist}
: "${PDK_ROOT:?PDK_ROOT must point at the PDK installation}"

kit=$PDK_ROOT/ihp-sg13g2/libs.ref
top=gb_ttc_$build
work=$out/equiv
synth=$out/synth/$top.v
cell_lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# eqcheck refuses inputs in its working folder, so they go one folder below
test -d "$work/in/stages" || { echo "$work/in/stages is missing; run the synthesis of make pnr first"; exit 1; }
steps=${EQUIV_STEPS:-rtl_synth synth_routed}
test -f "$synth" || { echo "$synth is missing"; exit 1; }
cp "$synth" "$work/in/synth.v"
if [[ " $steps " == *" synth_routed "* ]]; then
  test -f "$routed" || { echo "$routed is missing"; exit 1; }
  cp "$routed" "$work/in/routed.v"
fi

# The SRAM macros are library cells without a function, so both sides keep
# them as boxes and the proof compares them at their pins.
macros=$(grep -oE '^\s*RM_IHPSG13_[A-Za-z0-9_]+' "$synth" | sort -u)
test -n "$macros" || { echo "no SRAM macro in $synth"; exit 1; }
libs=("$cell_lib")
for macro in $macros; do
  libs+=("$kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib")
done
lib_list=$(printf "'%s', " "${libs[@]}")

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

# RTL against the synthesized netlist. Synthesis removes constant and unread
# registers and merges others, so registers are free here.
cat > "$work/rtl_synth.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/synth.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'rtl_synth_report.json'
log_file: 'rtl_synth_equiv.log'
threads: ${EQUIV_THREADS:-4}
budget_wall_s: ${EQUIV_WALL_S:-3600}
JOB

# Synthesized against routed netlist, register by register, which also shows
# that the layout kept every register copy of the netlist.
cat > "$work/synth_routed.yaml" <<JOB
input_paths:
  - ['in/synth.v']
  - ['in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
registers: paired
clock: ['clk']
report_json: 'synth_routed_report.json'
log_file: 'synth_routed_equiv.log'
threads: ${EQUIV_THREADS:-4}
budget_wall_s: ${EQUIV_WALL_S:-3600}
JOB

# eqcheck refuses a path through a symbolic link, so it runs in the real folder
failed=0
for job in $steps; do
  rm -f "$work/${job}_report.json" "$work/${job}_equiv.log"
  start=$(date +%s)
  status=0
  (cd "$(realpath "$work")" && eqcheck --config "$job.yaml") > "$work/$job.out" 2>&1 || status=$?
  seconds=$(( $(date +%s) - start ))
  grep "Verdict" "$work/$job.out" | tail -1 | sed 's/^.*Verdict/Verdict/'
  case $status in
    0) echo "$top $job: equivalent, $seconds s" ;;
    1) echo "$top $job: NOT equivalent after $seconds s"; failed=1 ;;
    2) echo "$top $job: no answer after $seconds s"; failed=1 ;;
    *) echo "$top $job: eqcheck could not run (exit $status)"; failed=1 ;;
  esac
done
exit $failed
