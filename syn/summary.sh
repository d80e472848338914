#!/usr/bin/env bash
# Synthesis figures per unit and slow-corner timing
set -euo pipefail

work=${1:-build/synth}
top=${2:-kac_top}
stat=$work/reports/asap7/$top/base/synth_stat.txt
sta=$work/sta.log

# Use the cell budget of the top: 20,000 for the LPM engine, 30,000 for the flow table and
# 50,000 for the classifier
case $top in
  kac_lpm_top) budget=20000 ;;
  kac_flow_top) budget=30000 ;;
  *) budget=50000 ;;
esac

# Count standard cells per unit, leaving the macros out
echo "Standard cells outside macros, per unit (budget $budget for the block)"
awk -v budget="$budget" -v top="$top" '
  BEGIN { prefix = top; sub(/top$/, "", prefix) }
  /^=== design hierarchy ===/ { done = 1 }
  done { next }
  /^=== .* ===$/ {
    name = $2
    if (name == top) { unit = top }
    else { path = name; sub(/^[^$]*\$/, "", path); split(path, part, "."); unit = prefix substr(part[2], 3) }
    next
  }
  $NF == "cells" { cells[unit] += $1; next }
  $NF ~ /^fake(ram|regfile)/ { macros[unit] += $1; byname[$NF] += $1 }
  END {
    for (unit in cells) {
      std = cells[unit] - macros[unit]
      total += std
      printf "  %-10s %8d cells %4d macros\n", unit, std, macros[unit] | "sort"
    }
    close("sort")
    printf "  %-10s %8d cells, %s the budget of %d\n", "total", total, total < budget ? "within" : "OVER", budget
    for (macro in byname) printf "  macro %s x %d\n", macro, byname[macro]
  }' "$stat"

# Report the worst setup paths
echo
echo "Setup at the slow corner (WC), synthesized netlist, ideal clocks"
grep -E "^(wns|tns)" "$sta" | sed 's/^/  /'
awk '
  /^Startpoint:/ { start = $2 }
  /^Endpoint:/ { end = $2 }
  /slack \((MET|VIOLATED)\)/ { printf "  slack %8s ps  %s -> %s\n", $1, start, end }' "$sta" | head -n 10
