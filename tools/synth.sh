#!/usr/bin/env bash
# Synthesize one build at the slow corner with the SRAM macros mapped.
# Usage: tools/synth.sh large|small OUTDIR [FILELIST]
set -euo pipefail

build=${1:?build name}
out=${2:?output folder}
: "${PDK_ROOT:?PDK_ROOT must point at the PDK installation}"

kit=$PDK_ROOT/ihp-sg13g2/libs.ref
top=gb_ttc_$build
files=${3:-rtl/$top.f}
keep_list=${SEU_KEEP_LIST:-syn/seu_keep.txt}
mkdir -p "$out"

libs=(--lib "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
for lib in "$kit"/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib; do
  libs+=(--lib "$lib")
done

# gatesyn joins registers that always hold the same value and may fold a
# check that it proves constant from reset, so the register copies and the
# check nets of the upset protection are kept by set_dont_touch, each copy
# by a pattern of its own. Kept copies get their own next-state logic back to
# the nearest kept net, so the net of the shared next value is kept too.
test -f "$keep_list" || { echo "$keep_list is missing"; exit 1; }
awk -v build="$build" '
  { sub(/#.*/, "") }
  NF == 0 { next }
  NF != 4 && !(NF == 5 && $1 == "copy") {
    printf "%s:%d: expected four fields, or five for a copy\n", FILENAME, FNR > "/dev/stderr"
    bad = 1
    next
  }
  $3 != "both" && $3 != build { next }
  $1 == "copy" {
    if (!match($4, /\{[^{}]*\}/)) {
      printf "%s:%d: a copy names its copies as {a,b,c}\n", FILENAME, FNR > "/dev/stderr"
      bad = 1
      next
    }
    head = substr($4, 1, RSTART - 1)
    tail = substr($4, RSTART + RLENGTH)
    n = split(substr($4, RSTART + 1, RLENGTH - 2), names, ",")
    for (i = 1; i <= n; i++) printf "set_dont_touch [get_cells {%s%s%s*}]\n", head, names[i], tail
    if (NF == 5) printf "set_dont_touch [get_nets {%s}]\n", $5
    next
  }
  $1 == "check" || $1 == "net" { printf "set_dont_touch [get_nets {%s}]\n", $4 }
  END { exit bad }
' "$keep_list" > "$out/seu_keep.sdc"

gatesyn --top "$top" "${libs[@]}" \
  --lef "$kit/sg13g2_stdcell/lef/sg13g2_tech.lef" \
  --lef "$kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef" \
  --sdc syn/gb_ttc.sdc --sdc "$out/seu_keep.sdc" --same-polarity \
  -D GB_SRAM_MACROS \
  -o "$out/$top.v" \
  -F "$files" 2>&1 | tee "$out/$top.log"

# A keep pattern that names nothing is only a warning of the constraints
# reader; the netlist check would find the loss later, but say it here.
if grep -q "SDC-002.*seu_keep.sdc" "$out/$top.log"; then
  grep "SDC-002.*seu_keep.sdc" "$out/$top.log"
  echo "synthesis of $top: a keep pattern of $keep_list names nothing"
  exit 1
fi
