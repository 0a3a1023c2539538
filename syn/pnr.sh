#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 1 ] || [ -z "${UNIT:-}" ]; then
  echo "usage: UNIT=<module> syn/pnr.sh BUILD_DIR" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
unit=$UNIT
mkdir -p "$1"
build=$(cd "$1" && pwd)
export TMPDIR=/tmp

for tool in yosys openroad make python3; do
  command -v "$tool" > /dev/null || { echo "pnr: $tool not found" >&2; exit 1; }
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2
  exit 1
fi

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/config.mk"
  "WORK_HOME=$build" "DESIGN_NAME=$unit" "NUM_CORES=${NUM_CORES:-$(nproc)}"
  "POST_FINAL_REPORT_TCL=$root/syn/signoff.tcl" "PNR_SIZE=${PNR_SIZE:-full}")

# LAYOUT
# Every step runs again from synthesis, so an RTL edit is never hidden by make.
"${flow[@]}" clean_all > /dev/null
log=$build/$unit.pnr.log
start=$(date +%s)
"${flow[@]}" finish > "$log" 2>&1 || {
  tail -n 30 "$log" >&2
  echo "pnr: the flow stopped for $unit, see $log" >&2
  exit 1
}
echo "pnr: $unit (${PNR_SIZE:-full} size) laid out in $(( ($(date +%s) - start) / 60 )) minutes"

# REPORT
python3 "$root/syn/pnr_table.py" --build "$build" "$unit"
