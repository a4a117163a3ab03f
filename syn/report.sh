#!/usr/bin/env bash
# usage: syn/report.sh <synthesis work directory>
set -euo pipefail

work=$1
syn=$(dirname "$0")
results=$work/results/ihp-sg13g2/bcp_top/base
summary=$work/summary.txt

# standard-cell area limits in mm2, ingress for all links, top for the glue
area_target=2.0
limits="ingress 0.74 merge 0.24 calib 0.11 coinc 0.28 lor 0.18 hist 0.18 list 0.05 axi 0.04 regs 0.10 top 0.03"

fail() {
  echo "synth report: $*" >&2
  exit 1
}

rm -f "$summary" "$work/netlist_figures.txt" "$work/unit_area.txt"
for file in "$results/1_2_yosys.v" "$results/1_2_yosys.sdc" "$results/1_1_yosys_canonicalize.rtlil" "$work/flow_vars.txt"; do
  test -s "$file" || fail "$file is missing"
done
slow_libs=$(sed -n 's/^SLOW_LIB_FILES: //p' "$work/flow_vars.txt")
test -n "$slow_libs" || fail "SLOW_LIB_FILES is empty in $work/flow_vars.txt"
layout_units=$(sed -n 's/^BCP_LAYOUT_UNITS: //p' "$work/flow_vars.txt")
test -n "$layout_units" || fail "BCP_LAYOUT_UNITS is empty in $work/flow_vars.txt"
links=$(sed -n 's/^`define BCP_NUM_MOD \([0-9][0-9]*\).*/\1/p' "$syn/../rtl/bcp_defs.vh")
test -n "$links" || fail "BCP_NUM_MOD not found in rtl/bcp_defs.vh"

# flat netlist, slow corner
REPORT_LIBS=$slow_libs \
REPORT_NETLIST=$results/1_2_yosys.v \
REPORT_SDC=$results/1_2_yosys.sdc \
REPORT_FIGURES=$work/netlist_figures.txt \
REPORT_PATH=$work/critical_path.rpt \
  sta -no_init -no_splash -exit "$syn/netlist_report.tcl" > "$work/sta.log" 2>&1 ||
  fail "OpenSTA failed, see $work/sta.log"
# a port missing from the netlist is only a warning to read_sdc
if grep -Eq '^(Error|Warning)' "$work/sta.log"; then
  fail "OpenSTA reported problems, see $work/sta.log"
fi

# units mapped one by one
TMPDIR=/tmp \
REPORT_WORK=$work \
REPORT_RTLIL=$results/1_1_yosys_canonicalize.rtlil \
  yosys -q -l "$work/unit_area.log" -c "$syn/unit_area.tcl" > /dev/null 2>&1 ||
  fail "yosys unit area pass failed, see $work/unit_area.log"

status=0
awk -v target="$area_target" -v limits="$limits" -v links="$links" -v layout_units="$layout_units" \
  -f "$syn/report.awk" \
  "$work/netlist_figures.txt" "$work/unit_area.txt" > "$summary" || status=$?
if [ ! -s "$summary" ] || [ "$status" -eq 2 ]; then
  rm -f "$summary"
  fail "figures incomplete, no summary written"
fi
cat "$summary"
echo
echo "critical path report: $work/critical_path.rpt"
[ "$status" -eq 0 ] || fail "untimed endpoints"
