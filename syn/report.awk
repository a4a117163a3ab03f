# reads the netlist figures, then the unit areas
# exit 2 for missing or unparsed figures, 1 for untimed endpoints

function problem(text) {
  printf "synth report: %s\n", text > "/dev/stderr"
  failed = 1
  exit 2
}
function number(value, what) {
  if (value !~ /^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$/)
    problem(what " is not a number (" value ")")
  return value + 0
}
function verdict(ok) {
  return ok ? "pass" : "over"
}

FNR == 1 {
  file++
}

file == 1 {
  if ($1 == "stdcells" && NF == 3) {
    cells = number($2, "cell count"); stdcell_area = number($3, "standard cell area")
  } else if ($1 == "logic_area" && NF == 2) {
    logic_area = number($2, "logic area")
  } else if ($1 == "buffers" && NF == 3) {
    buffers = number($2, "buffer count"); buffer_area = number($3, "buffer area")
  } else if ($1 == "macro" && NF == 4) {
    macro_name[++macros] = $2
    macro_count[macros] = number($3, "macro count")
    macro_area[macros] = number($4, "macro area")
  } else if ($1 == "worst_slack" && NF == 2) {
    worst = number($2, "worst slack"); have_worst = 1
  } else if ($1 == "critical_path" && NF == 5) {
    critical = sprintf("%s (%s) -> %s (%s)", $3, $2, $5, $4)
  } else if ($1 == "critical_stages" && NF == 5) {
    stages = number($2, "stages"); stage_buffers = number($3, "buffers on path")
    fanout = number($4, "fanout"); fanout_pin = $5
  } else if ($1 == "path" && NF == 7) {
    path[++paths] = sprintf("  %8.3f  %s (%s) -> %s (%s), fanout %d", number($2, "path slack"),
      $4, $3, $6, $5, number($7, "path fanout"))
  } else if ($1 == "unit_slack" && NF == 6) {
    unit_slack[++unit_slacks] = sprintf("  %-8s %8.3f  %s -> %s (from %s)", $2, number($3, "unit slack"), $5, $6, $4)
  } else if ($1 == "endpoints" && NF == 4) {
    timed[$2] = number($3, "timed endpoints"); untimed[$2] = number($4, "untimed endpoints")
  } else if ($1 == "asynchronous_endpoints" && NF == 2) {
    asynchronous = number($2, "asynchronous endpoints")
  } else if ($1 == "unloaded_outputs" && NF == 2) {
    unloaded = number($2, "unloaded outputs")
  } else if ($1 == "untimed_pin" && NF == 3) {
    untimed_pin[++untimed_pins] = "  untimed " $2 " " $3
  } else if ($1 == "latch_slack" && NF == 2) {
    latch_slack = number($2, "latch slack")
  } else {
    problem("unparsed netlist figure: " $0)
  }
  next
}

file == 2 {
  if ($1 == "wire_load_row" && NF == 4) {
    rows++
    row_from[rows] = number($2, "wire load area"); row_to[rows] = number($3, "wire load area")
    row_model[rows] = $4
    next
  }
  if ($1 != "unit" || NF != 8)
    problem("unparsed unit figure: " $0)
  if ($2 in unit_area)
    problem("unit " $2 " reported twice")
  unit_name[++units] = $2
  unit_count[$2] = number($3, "unit instances")
  unit_area[$2] = number($4, "unit area")
  unit_latches[$2] = number($5, "unit latches")
  unit_layout[$2] = $6
  unit_model[$2] = $7
  unit_selecting[$2] = $8
  next
}

END {
  if (failed)
    exit 2
  missing = ""
  if (cells == "") missing = missing " area"
  if (logic_area == "") missing = missing " logic-area"
  if (rows == 0) missing = missing " wire-load-table"
  if (buffers == "") missing = missing " buffers"
  if (macros == 0) missing = missing " macros"
  if (!have_worst) missing = missing " worst-slack"
  if (critical == "" || stages == "") missing = missing " critical-path"
  if (paths != 10) missing = missing " ten-paths"
  if (unit_slacks == 0) missing = missing " unit-slack"
  if (!("latch" in timed) || !("flop" in timed) || !("other" in timed) || asynchronous == "" || unloaded == "") missing = missing " endpoints"
  if (timed["latch"] > 0 && latch_slack == "") missing = missing " latch-slack"
  limited = split(limits, field, " ") / 2
  for (i = 1; i <= limited; i++) {
    order[i] = field[2 * i - 1]
    limit[order[i]] = field[2 * i]
    if (!(order[i] in unit_area)) missing = missing " unit-" order[i]
  }
  for (u = 1; u <= units; u++) {
    if (!(unit_name[u] in limit)) missing = missing " limit-" unit_name[u]
    if (unit_layout[unit_name[u]] != "top" && index(" " layout_units " ", " " unit_layout[unit_name[u]] " ") == 0)
      missing = missing " layout-of-" unit_name[u]
  }
  layouts = split(layout_units, layout, " ")
  if (layouts == 0) missing = missing " layout-units"
  for (l = 1; l <= layouts; l++) {
    found = 0
    for (u = 1; u <= units; u++)
      if (unit_layout[unit_name[u]] == layout[l]) found = 1
    if (!found) missing = missing " layout-" layout[l]
  }
  if (!("ingress" in unit_count) || unit_count["ingress"] < 1 || links % unit_count["ingress"] != 0)
    missing = missing " ingress-instances"
  if (missing != "") {
    printf "synth report: missing figures:%s\n", missing > "/dev/stderr"
    exit 2
  }

  flat_model = row_model[rows]
  for (r = rows; r >= 1; r--)
    if (logic_area >= row_from[r] && logic_area < row_to[r]) flat_model = row_model[r]

  # report units that share one layout unit, and so one wire load
  for (i = 1; i <= limited; i++) {
    name = order[i]
    if (name != "top")
      members[unit_layout[name]] = (members[unit_layout[name]] == "") ? name : members[unit_layout[name]] " + " name
  }

  printf "Area, layout units and glue, each mapped on its own with the wire load that its own\n"
  printf "standard-cell area selects (the table default_wire_load_selection of the library)\n"
  printf "  %-22s %9s %8s %10s %6s %8s %-9s %10s\n", "unit", "instances", "mm2", "um2 each", "limit",
    "latches", "wire load", "from um2"
  for (i = 1; i <= limited; i++) {
    name = order[i]
    label = name
    if (name == "ingress")
      label = sprintf("ingress, all %d links", links)
    else if (name == "top")
      label = "top glue"
    unit_total += unit_area[name]
    from = unit_selecting[name]
    if (members[unit_layout[name]] ~ / /)
      from = from " (" members[unit_layout[name]] ")"
    printf "  %-22s %9d %8.3f %10.0f %6.2f %8d %-9s %10s  %s\n", label, unit_count[name], unit_area[name] / 1e6,
      unit_area[name] / unit_count[name], limit[name], unit_latches[name], unit_model[name], from,
      verdict(unit_area[name] / 1e6 <= limit[name])
  }
  limit_total = 0
  for (i = 1; i <= limited; i++)
    limit_total += limit[order[i]]
  printf "  %-22s %9s %8.3f %10s %6.2f\n", "sum", "", unit_total / 1e6, "", limit_total
  per_link = unit_area["ingress"] / links
  printf "  ingress instance of %d link%s: %.0f um2 against %.0f um2, %.0f um2 a link\n\n",
    links / unit_count["ingress"], (links / unit_count["ingress"] > 1) ? "s" : "",
    unit_area["ingress"] / unit_count["ingress"], limit["ingress"] * 1e6 / unit_count["ingress"], per_link
  printf "Block area, sum of the layout units and glue\n"
  printf "  standard cells    %7.3f mm2, target %.2f mm2  %s\n\n", unit_total / 1e6, target,
    verdict(unit_total / 1e6 <= target)

  printf "Area, flat netlist, wire load %s (selected by its %.3f mm2 of logic), not the target figure\n",
    flat_model, logic_area / 1e6
  printf "  standard cells    %7.3f mm2 %7d cells\n", stdcell_area / 1e6, cells
  printf "  of which buffers  %7.3f mm2 %7d cells\n\n", buffer_area / 1e6, buffers

  printf "SRAM macros, not in the standard-cell area\n"
  for (m = 1; m <= macros; m++) {
    printf "  %-34s %2d  %7.4f mm2\n", macro_name[m], macro_count[m], macro_count[m] * macro_area[m] / 1e6
    macro_total += macro_count[m] * macro_area[m]
    macro_instances += macro_count[m]
  }
  printf "  %-34s %2d  %7.4f mm2\n\n", "total", macro_instances, macro_total / 1e6

  printf "Timing before placement, slow corner, setup\n"
  printf "  worst slack  %8.3f ns  %s\n", worst, (worst >= 0) ? "met" : "violated"
  printf "  critical path  %s\n", critical
  printf "  %d stages, %d of them buffers, largest fanout %d at %s\n\n", stages, stage_buffers, fanout, fanout_pin

  printf "Ten worst endpoints\n"
  for (p = 1; p <= paths; p++)
    printf "%s\n", path[p]
  printf "\n"

  printf "Worst slack per endpoint unit\n"
  for (s = 1; s <= unit_slacks; s++)
    printf "%s\n", unit_slack[s]
  printf "\n"

  printf "Endpoints\n"
  printf "  latch data pins  %7d timed %5d untimed", timed["latch"], untimed["latch"]
  if (timed["latch"] > 0)
    printf ", worst slack %.3f ns", latch_slack
  printf "\n"
  printf "  flop data pins   %7d timed %5d untimed\n", timed["flop"], untimed["flop"]
  printf "  other            %7d timed %5d untimed\n", timed["other"], untimed["other"]
  printf "  behind asynchronous inputs, untimed by the SDC: %d\n", asynchronous
  printf "  unloaded cell outputs, not timed: %d\n", unloaded
  for (p = 1; p <= untimed_pins && p <= 10; p++)
    printf "%s\n", untimed_pin[p]
  if (untimed_pins > 10)
    printf "  and %d more\n", untimed_pins - 10
  exit (untimed_pins > 0) ? 1 : 0
}
