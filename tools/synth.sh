#!/usr/bin/env bash
# Synthesize one build at the slow corner with the SRAM macros mapped.
# Usage: tools/synth.sh large|small OUTDIR [FILELIST]
# SYNTH_STAGES names a folder for the inner stages that guide the
# equivalence checker.
set -euo pipefail

build=${1:?build name}
out=${2:?output folder}
: "${PDK_ROOT:?PDK_ROOT must point at the PDK installation}"

kit=$PDK_ROOT/ihp-sg13g2/libs.ref
top=gb_ttc_$build
files=${3:-rtl/$top.f}
keep_list=${SEU_KEEP_LIST:-syn/seu_keep.txt}
mkdir -p "$out"
script=$out/synth.tcl

# libraries
{
  echo "read_liberty {$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib}"
  for lib in "$kit"/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib; do
    echo "read_liberty {$lib}"
  done
  echo "read_lef -tech {$kit/sg13g2_stdcell/lef/sg13g2_tech.lef}"
  echo "read_lef {$kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef}"
} > "$script"

# sources, with paths of the file list taken from its own folder
test -f "$files" || { echo "$files is missing"; exit 1; }
awk -v top="$top" -v dir="$(dirname "$files")" '
  { sub(/\/\/.*/, ""); sub(/#.*/, "") }
  NF == 0 { next }
  {
    for (i = 1; i <= NF; i++) {
      word = $i
      if (word ~ /^\+incdir\+/) {
        n = split(substr(word, 9), parts, "+")
        for (j = 1; j <= n; j++) if (parts[j] != "") options = options " -include {" dir "/" parts[j] "}"
      } else if (word ~ /^\+define\+/) {
        n = split(substr(word, 9), parts, "+")
        for (j = 1; j <= n; j++) if (parts[j] != "") options = options " -define {" parts[j] "}"
      } else if (word ~ /^[-+]/) {
        printf "%s:%d: %s is not understood here\n", FILENAME, FNR, word > "/dev/stderr"
        bad = 1
      } else {
        sources = sources " {" (word ~ /^\// ? word : dir "/" word) "}"
      }
    }
  }
  END {
    if (bad) exit 1
    printf "read_rtl -top %s -define GB_SRAM_MACROS%s%s\n", top, options, sources
  }
' "$files" >> "$script"

# Every module is kept, so that the area can be split by unit, and logic is
# still optimized across the borders. This cost about 0.1 % of area in a trial
# on the DMA. The netlist is written with its modules because a flat one
# names a net that crosses a port by its outer name, which is often made up,
# and the check nets of the keep list would lose their names.
#
# The voted register is kept by name as well, which keeps its border: no
# logic crosses it, so its three copies load the one net of its next port and
# the logic before that port is built once. Under -across alone gatesyn gave
# each copy its own next-state logic in some runs (FLOW-081).
cat >> "$script" <<EOF
set_design_rules -same_polarity
set_keep_hierarchy -all -across
set_keep_hierarchy gb_vote_reg
link_design $top
read_sdc syn/gb_ttc.sdc
EOF

# gatesyn joins registers that always hold the same value and may fold a
# check that it proves constant from reset, so the register copies and the
# check nets of the upset protection are kept by set_dont_touch, each copy by
# a pattern of its own. A copy under dont_touch gets gates of its own back to
# the nearest port or kept net, which inside gb_vote_reg is its next port, so
# no gate is copied. The registers of a reg entry are only looked up.
#
# Names in constraints need a slash behind each kept instance, while the keep
# list names objects as the flat netlist does, with dots. So each pattern is
# looked up by its last part and matched on the full name with dots. A
# pattern that names nothing stops the run.
cat >> "$script" <<'EOF'
proc find_named {kind pattern} {
  set last [lindex [split $pattern .] end]
  set wanted [string map {[ \\[ ] \\] ? \\? \\ \\\\} $pattern]
  set found {}
  foreach object [get_$kind -hierarchical -quiet "*$last"] {
    if {[string match $wanted [string map {/ .} [get_full_name $object]]]} {
      lappend found $object
    }
  }
  if {[llength $found] == 0} {
    error "keep list: no $kind named $pattern"
  }
  return $found
}

proc keep {kind pattern} {
  set_dont_touch [find_named $kind $pattern]
}

proc look_up {kind pattern} {
  find_named $kind $pattern
}
EOF

test -f "$keep_list" || { echo "$keep_list is missing"; exit 1; }
awk -v build="$build" '
  { sub(/#.*/, "") }
  NF == 0 { next }
  NF != 4 {
    printf "%s:%d: expected four fields\n", FILENAME, FNR > "/dev/stderr"
    bad = 1
    next
  }
  $1 != "copy" && $1 != "check" && $1 != "net" && $1 != "reg" {
    printf "%s:%d: unknown kind %s\n", FILENAME, FNR, $1 > "/dev/stderr"
    bad = 1
    next
  }
  $3 != "both" && $3 != "large" && $3 != "small" {
    printf "%s:%d: unknown build %s\n", FILENAME, FNR, $3 > "/dev/stderr"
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
    for (i = 1; i <= n; i++) printf "keep cells {%s%s%s*}\n", head, names[i], tail
    next
  }
  $1 == "check" || $1 == "net" { printf "keep nets {%s}\n", $4 }
  $1 == "reg" { printf "look_up cells {%s*}\n", $4 }
  END { exit bad }
' "$keep_list" >> "$script"

# At the default effort the large build missed the clock by 0.45 ns on the
# symbol-sync path; high effort met it, in about four times the run time.
# Synthesis aims at 80 % of the period. At 90 % the estimate left 1.2 ns of
# the slow corner to the layout, but gatesyn still built slow adders that only
# cell sizing in the layout would rescue: about 600 endpoints of each build
# failed before repair by up to 2.1 ns.
stages_option=""
if [ -n "${SYNTH_STAGES:-}" ]; then
  stages_option=" -stages {$SYNTH_STAGES}"
fi
cat >> "$script" <<EOF
set_layout_estimate -figures {aim 0.8}
synthesize -effort high$stages_option
report_results
write_netlist {$out/$top.v}
puts "==== timing report ===="
report_wns
report_tns
report_estimate -path_count 4
report_checks -path_count 200 -format end
puts "==== failing endpoints ===="
report_checks -path_count 100000 -slack_max 0 -format end
puts "==== end of failing endpoints ===="
report_checks -path_count 25
puts "==== end of timing report ===="
EOF

start=$(date +%s)
status=0
rm -f "$out/run.json"
gatesyn --run-record "$out/run.json" "$script" > "$out/$top.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
if [ $status -ne 0 ]; then
  grep -E "ERROR|Error|keep list" "$out/$top.log" | tail -20
  echo "synthesis of $top failed after $seconds s"
  exit 1
fi

# worst paths, with the worst and total negative slack, for timing work
sed -n '/^==== timing report ====$/,/^==== end of timing report ====$/p' \
  "$out/$top.log" > "$out/timing.txt"
test -s "$out/timing.txt" || { echo "no timing report in $out/$top.log"; exit 1; }
failing=$(sed -n '/^==== failing endpoints ====$/,/^==== end of failing endpoints ====$/p' \
  "$out/$top.log" | grep -c '^Endpoint' || true)

# summary for the area report
slack=$(sed -n 's/.*FLOW-040.* met with \([-0-9.]*\) ns to spare.*/\1/p; s/.*FLOW-040.* missed by \([-0-9.]*\) ns.*/-\1/p' "$out/$top.log" | head -1)
{
  echo "seconds $seconds"
  echo "slack_ns ${slack:-unknown}"
  echo "failing_endpoints_before_repair $failing"
} > "$out/summary.txt"
grep "FLOW-040" "$out/$top.log" || true
echo "synthesis of $top: $seconds s, slack ${slack:-unknown} ns"
