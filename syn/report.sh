#!/usr/bin/env bash
# usage: syn/report.sh <synthesis work directory>
set -euo pipefail

work=$1
syn=$(dirname "$0")
results=$work/results/ihp-sg13g2/bcp_top/base
summary=$work/summary.txt

area_target=2.0
period=15.625
budgets="ingress 0.95 merge 0.25 calib 0.08 coinc 0.18 lor 0.16 hist 0.15 list 0.05 axi 0.03 regs 0.12"

fail() {
  echo "synth report: $*" >&2
  exit 1
}

flow_var() {
  sed -n "s/^$1: //p" "$work/flow_vars.txt" | grep . || fail "flow variable $1 is empty"
}

rm -f "$summary"

for file in "$results/1_2_yosys.v" "$results/1_2_yosys.sdc" "$results/1_1_yosys_canonicalize.rtlil" "$work/flow_vars.txt"; do
  test -s "$file" || fail "$file is missing"
done

slow_libs=$(flow_var SLOW_LIB_FILES)
typ_stdcell_lib=$(flow_var TYP_LIB_FILES | tr ' ' '\n' | grep '/sg13g2_stdcell_' | head -1) ||
  fail "no standard cell library in TYP_LIB_FILES"
dont_use=$(flow_var DONT_USE_CELLS)

# netlist area and timing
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

# area per unit
TMPDIR=/tmp \
REPORT_LIBERTY=$typ_stdcell_lib \
REPORT_DONT_USE=$dont_use \
REPORT_RTLIL=$results/1_1_yosys_canonicalize.rtlil \
REPORT_STAT=$work/unit_stat.txt \
REPORT_UNITS=$work/unit_area.txt \
  yosys -q -l "$work/unit_area.log" -c "$syn/unit_area.tcl" > /dev/null 2>&1 ||
  fail "yosys unit area pass failed, see $work/unit_area.log"

awk -v target="$area_target" -v period="$period" -v budgets="$budgets" '
function number(value, what) {
  if (value !~ /^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$/) {
    printf "synth report: %s is not a number (%s)\n", what, value > "/dev/stderr"
    failed = 1
    exit 1
  }
  return value + 0
}
function verdict(ok) {
  return ok ? "PASS" : "FAIL"
}

FILENAME ~ /netlist_figures/ && $1 == "stdcells" {
  cells = number($2, "cell count"); stdcell_area = number($3, "standard cell area") }
FILENAME ~ /netlist_figures/ && $1 == "buffers" {
  buffers = number($2, "buffer count"); buffer_area = number($3, "buffer area") }
FILENAME ~ /netlist_figures/ && $1 == "macro" {
  macro_name[++macros] = $2
  macro_count[macros] = number($3, "macro count")
  macro_area[macros] = number($4, "macro area") }
FILENAME ~ /netlist_figures/ && $1 == "worst_slack" {
  worst = number($2, "worst slack"); have_worst = 1 }
FILENAME ~ /netlist_figures/ && $1 == "critical_path" && NF == 5 {
  critical = sprintf("%s (%s) -> %s (%s)", $3, $2, $5, $4) }
FILENAME ~ /netlist_figures/ && $1 == "critical_stages" && NF == 5 {
  stages = number($2, "stages"); stage_buffers = number($3, "buffers on path")
  fanout = number($4, "fanout"); fanout_pin = $5 }
FILENAME ~ /netlist_figures/ && $1 == "path" && NF == 6 {
  group = $3 " -> " $5
  if (!(group in group_index)) {
    group_index[group] = ++groups
    group_name[groups] = group
  }
  g = group_index[group]
  group_lines[g] = group_lines[g] sprintf("    %8.3f  %s -> %s\n", number($2, "path slack"), $4, $6)
  paths++ }
FILENAME ~ /netlist_figures/ && $1 == "unit_slack" && NF == 6 {
  unit_slack[++unit_slacks] = sprintf("  %-8s %8.3f  %s -> %s (from %s)", $2, number($3, "unit slack"), $5, $6, $4) }
FILENAME ~ /unit_area/ && $1 == "unit" && NF == 4 {
  unit_name[++units] = $2
  unit_count[$2] = number($3, "unit instances")
  unit_area[$2] = number($4, "unit area") }
FILENAME ~ /unit_area/ && $1 == "total" {
  unit_total = number($2, "hierarchical total") }

END {
  if (failed)
    exit 1
  missing = ""
  if (cells == "") missing = missing " area"
  if (buffers == "") missing = missing " buffers"
  if (macros == 0) missing = missing " macros"
  if (!have_worst) missing = missing " worst-slack"
  if (critical == "" || stages == "") missing = missing " critical-path"
  if (paths != 10) missing = missing " ten-paths"
  if (unit_slacks == 0) missing = missing " unit-slack"
  if (units == 0 || unit_total == "") missing = missing " unit-area"
  if (missing != "") {
    printf "synth report: missing sections:%s\n", missing > "/dev/stderr"
    exit 1
  }

  budgeted = split(budgets, field, " ") / 2
  for (i = 1; i <= budgeted; i++) {
    order[i] = field[2 * i - 1]
    budget[order[i]] = field[2 * i]
  }
  listed = budgeted
  for (u = 1; u <= units; u++)
    if (!(unit_name[u] in budget))
      order[++listed] = unit_name[u]

  printf "bcp_top on ihp-sg13g2, clk %.3f ns (%.0f MHz)\n\n", period, 1000 / period

  printf "Area\n"
  printf "  standard cells    %7.3f mm2, %d cells\n", stdcell_area / 1e6, cells
  printf "  of which buffers  %7.3f mm2, %d cells\n", buffer_area / 1e6, buffers
  printf "  target            %7.3f mm2  %s\n\n", target, verdict(stdcell_area / 1e6 <= target)

  printf "SRAM macros\n"
  for (m = 1; m <= macros; m++) {
    printf "  %-34s %2d  %7.4f mm2\n", macro_name[m], macro_count[m], macro_count[m] * macro_area[m] / 1e6
    macro_total += macro_count[m] * macro_area[m]
    macro_instances += macro_count[m]
  }
  printf "  %-34s %2d  %7.4f mm2\n\n", "total", macro_instances, macro_total / 1e6

  printf "Units (hierarchical mapping without buffers, %.3f mm2 in all)\n", unit_total / 1e6
  printf "  %-8s %9s %9s %9s\n", "unit", "instances", "mm2", "budget"
  for (i = 1; i <= listed; i++) {
    name = order[i]
    if (name in unit_area)
      printf "  %-8s %9d %9.3f", name, unit_count[name], unit_area[name] / 1e6
    else
      printf "  %-8s %9s %9s", name, "-", "-"
    printf " %9s\n", (name in budget) ? budget[name] : "-"
  }
  printf "\n"

  printf "Timing, slow corner, setup\n"
  printf "  worst slack  %8.3f ns  %s\n", worst, verdict(worst >= 0)
  printf "  critical path  %s\n", critical
  printf "  %d stages, %d of them buffers, largest fanout %d at %s\n\n", stages, stage_buffers, fanout, fanout_pin

  printf "Ten worst endpoints, by start and end unit\n"
  for (g = 1; g <= groups; g++)
    printf "  %s\n%s", group_name[g], group_lines[g]
  printf "\n"

  printf "Worst slack per endpoint unit\n"
  for (s = 1; s <= unit_slacks; s++)
    printf "%s\n", unit_slack[s]
}
' "$work/netlist_figures.txt" "$work/unit_area.txt" > "$summary" || {
  rm -f "$summary"
  fail "figures incomplete, no summary written"
}

cat "$summary"
echo
echo "critical path report: $work/critical_path.rpt"
