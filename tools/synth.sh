#!/usr/bin/env bash
# Synthesize one build at the slow corner with the SRAM macros mapped.
# Usage: tools/synth.sh large|small OUTDIR
set -euo pipefail

build=${1:?build name}
out=${2:?output folder}
: "${PDK_ROOT:?PDK_ROOT must point at the PDK installation}"

kit=$PDK_ROOT/ihp-sg13g2/libs.ref
top=gb_ttc_$build
mkdir -p "$out"

libs=(--lib "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
for lib in "$kit"/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib; do
  libs+=(--lib "$lib")
done

gatesyn --top "$top" "${libs[@]}" \
  --lef "$kit/sg13g2_stdcell/lef/sg13g2_tech.lef" \
  --lef "$kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef" \
  --sdc syn/gb_ttc.sdc --same-polarity \
  -D GB_SRAM_MACROS \
  -o "$out/$top.v" \
  -F "rtl/$top.f" 2>&1 | tee "$out/$top.log"
