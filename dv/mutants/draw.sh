#!/usr/bin/env bash
# Draw one-line RTL faults for the mutant table
set -euo pipefail
cd "$(dirname "$0")/../.."

table=${1:-dv/mutants/mutants.tsv}
count=${MUTANT_COUNT:-30}
seed=${MUTANT_SEED:-kerry-acl-mutants}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# List the unit files, leaving out the packages, top levels and wrappers. MUTANT_FILES narrows the
# draw to the files whose names match one extended regular expression, for one block's rows.
files=$(ls rtl/kac_*.sv | grep -v -e _pkg -e _top -e kac_ram_sp -e kac_ram_macro -e kac_clkgate \
  | grep -E "${MUTANT_FILES:-.}")

# Find candidate lines with their class and one fault from the operator list
for file in $files; do
  awk -v file="$file" '
    function trim(text) { sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); return text }
    /^[ \t]*`if(n)?def/ { skip++; next }
    skip && /^[ \t]*`endif/ { skip--; next }
    skip { next }
    /always_ff|always_comb|always_latch/ { in_always = 1 }
    /^  end/ && !/^   / { in_always = 0 }
    {
      text = trim($0)
      if (text ~ /^\/\// || text ~ /^`/ || text ~ /(localparam|parameter|input|output|for \(|assert|assume|cover|\$error|\$display|\$fatal|typedef|rst_ni|begin :)/) next
      sub(/[ \t]*\/\/.*$/, "", text)
      control = (text ~ /^(if|else if|end else if) \(/) ||
                (text ~ /^(assign )?[a-z_\[\]0-9.]*(valid|ready|state|busy|done|free|full|empty|stop|last|grant|req|fire|pop|push|head|tail|count|alloc)[a-z_\[\]0-9.]* *(<=|=) /)
      if (!control && !(text ~ /^(assign )?[a-z_][a-z_0-9.\[\]:+ ]* (<=|=) /)) next
      if (!control && !in_always && text !~ /^assign /) next

      # Operators in a fixed order, one picked per line by its line number
      n = 0
      if (index(text, " == ")) { n++; from[n] = " == "; to[n] = " != " }
      if (index(text, " != ")) { n++; from[n] = " != "; to[n] = " == " }
      if (index(text, " && ")) { n++; from[n] = " && "; to[n] = " || " }
      if (index(text, " || ")) { n++; from[n] = " || "; to[n] = " && " }
      if (index(text, " < ")) { n++; from[n] = " < "; to[n] = " <= " }
      if (index(text, " > ")) { n++; from[n] = " > "; to[n] = " >= " }
      if (index(text, " >= ")) { n++; from[n] = " >= "; to[n] = " > " }
      if (index(text, " + ")) { n++; from[n] = " + "; to[n] = " - " }
      if (index(text, " - ")) { n++; from[n] = " - "; to[n] = " + " }
      if (index(text, " & ")) { n++; from[n] = " & "; to[n] = " | " }
      if (index(text, " | ")) { n++; from[n] = " | "; to[n] = " & " }
      if (index(text, " ^ ")) { n++; from[n] = " ^ "; to[n] = " | " }
      if (index(text, "1'\''b1")) { n++; from[n] = "1'\''b1"; to[n] = "1'\''b0" }
      if (index(text, "1'\''b0")) { n++; from[n] = "1'\''b0"; to[n] = "1'\''b1" }
      if (text ~ /^(if|else if|end else if) \(.*\) begin$/) { n++; from[n] = "IF"; to[n] = "" }
      if (n == 0) next
      pick = FNR % n + 1
      if (from[pick] == "IF") {
        new = text
        sub(/if \(/, "if (!(", new)
        sub(/\) begin$/, ")) begin", new)
      } else {
        at = index(text, from[pick])
        new = substr(text, 1, at - 1) to[pick] substr(text, at + length(from[pick]))
      }
      printf "%s\t%d\t%s\t%s\t%s\n", file, FNR, control ? "control" : "datapath", trim($0), new
    }' "$file"
done > "$work/candidates"

# Leave out lines already in the table
touch "$table"
awk -F'\t' 'FILENAME == ARGV[1] { if ($1 !~ /^#/) seen[$2 "\t" $3] = 1; next } !(($1 "\t" $2) in seen)' \
  "$table" "$work/candidates" > "$work/fresh"

# Draw half of the faults from each class
random_source() {
  python3 -c 'import random, sys; random.seed(sys.argv[1]); sys.stdout.buffer.write(random.randbytes(1 << 20))' "$seed-$1" 2>/dev/null
}
for class in control datapath; do
  grep -P "\t$class\t" "$work/fresh" | shuf -n $((count / 2)) --random-source=<(random_source "$class") || true
done > "$work/drawn"

# Name the test that should catch each fault
test_for() {
  local file=$1 unit_tb listed=""
  for unit_tb in dv/unit/*/tb.f; do
    [ -f "$unit_tb" ] && grep -qx "$file" "$unit_tb" || continue
    case $(basename "$file" .sv) in "$(basename "$(dirname "$unit_tb")")"*)
      echo "tb_$(basename "$(dirname "$unit_tb")")"; return ;;
    esac
    [ -n "$listed" ] || listed=tb_$(basename "$(dirname "$unit_tb")")
  done
  if [ -n "$listed" ]; then
    echo "$listed"
    return
  fi
  case $file in
    rtl/kac_reg*) echo regs ;;
    rtl/kac_lpm_reg* | rtl/kac_axil_slave*) echo lpm_regs ;;
    rtl/kac_lpm_*) echo lpm_random ;;
    rtl/kac_flow_reg*) echo flow_regs ;;
    rtl/kac_flow_*) echo flow_random ;;
    *) echo ipv4_random_1k ;;
  esac
}

# Append the rows with fresh identifiers
if [ ! -s "$table" ]; then
  {
    echo "# Deliberate test bugs. run.sh applies each row to a copy of the tree in build/mutants/<id>/, never to rtl/."
    echo "# A row runs in make ci once ci is yes, which is set when the tests of its unit first pass. A survivor needs a new test, an equivalence proof or a waiver reason (two at most)."
    printf '# id\tfile\tline\tclass\told\tnew\ttest\tci\twaiver\n'
  } > "$table"
fi
last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
sort -t$'\t' -k1,1 -k2,2n "$work/drawn" | while IFS=$'\t' read -r file line class old new; do
  last=$((last + 1))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\tno\t\n' "$last" "$file" "$line" "$class" "$old" "$new" "$(test_for "$file")"
done >> "$table"
echo "drew $(wc -l < "$work/drawn") faults from $(wc -l < "$work/fresh") candidate lines into $table"
