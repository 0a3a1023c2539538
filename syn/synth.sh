#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: [UNIT=<module>] syn/synth.sh BUILD_DIR" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
unit=${UNIT:-mz_dsp}
mkdir -p "$1"
build=$(cd "$1" && pwd)
export TMPDIR=/tmp

for tool in yosys openroad sta make; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2
  exit 1
fi

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/config.mk"
  "WORK_HOME=$build" "DESIGN_NAME=$unit")
results=$build/results/asap7/$unit/base
reports=$build/reports/asap7/$unit/base
logs=$build/logs/asap7/$unit/base

# SYNTHESIS
# Start from a clean synthesis so that an RTL edit is never hidden by make.
"${flow[@]}" clean_synth > /dev/null
"${flow[@]}" synth > "$build/$unit.synth.log" 2>&1 || {
  tail -n 20 "$build/$unit.synth.log" >&2

  # The Yosys log keeps no slang diagnostics, so show them from slang itself.
  if grep -q 'elaboration failed' "$build/$unit.synth.log"; then
    (cd "$root" && slang -q -D SYNTHESIS -f rtl/mz_dsp.f --top "$unit") >&2 || true
  fi
  echo "synth: ORFS synthesis of $unit failed, see $build/$unit.synth.log" >&2
  exit 1
}
netlist=$results/1_2_yosys.v
[ -s "$netlist" ] || { echo "synth: no netlist for $unit" >&2; exit 1; }

# STATIC TIMING
libs=$("${flow[@]}" --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "synth: no WC liberty files" >&2; exit 1; }
MZ_TOP=$unit MZ_NETLIST=$netlist MZ_SDC=$root/syn/constraint.sdc MZ_LIBS=$libs \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$build/$unit.sta.log" 2>&1 || {
  tail -n 40 "$build/$unit.sta.log" >&2
  echo "synth: STA of $unit failed, see $build/$unit.sta.log" >&2
  exit 1
}
if grep -q -E '^(Error|\[ERROR)' "$build/$unit.sta.log"; then
  grep -E '^(Error|\[ERROR)' "$build/$unit.sta.log" >&2
  echo "synth: STA of $unit reported errors" >&2
  exit 1
fi
for section in SUMMARY FLOPS; do
  grep -q "^$section $unit\$" "$build/$unit.sta.log" || {
    echo "synth: STA of $unit gave no $section section" >&2
    exit 1
  }
done

# REPORT
stat=$reports/synth_stat.txt
[ -s "$stat" ] || { echo "synth: no cell statistics for $unit" >&2; exit 1; }
cells=$(awk '$3 == "cells" { print $1; exit }' "$stat")
area=$(sed -n "s/^ *Chip area for module .*: //p" "$stat" | head -n 1)
[ -n "$cells" ] && [ -n "$area" ] || { echo "synth: no cell count in $stat" >&2; exit 1; }
echo "synth: $unit on ASAP7, WC corner, netlist $netlist"
echo "  cells $cells, area $area um2"
echo "  latch inference messages: $(cat "$logs"/1_*.log | grep -c -i 'latch inferred' || true)"

cat "$build/$unit.sta.log"
