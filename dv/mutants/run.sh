#!/usr/bin/env bash
# Run the mutant table, each fault on its own copy of the tree
set -euo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-1200}
proof_limit=${MUTANT_PROOF_TIMEOUT:-600}
scope=ci
if [ "${1:-}" = "--all" ]; then
  scope=all
  shift
fi
root=$(pwd)
build=${MUTANT_BUILD:-build}
unset MAKEFLAGS MFLAGS MAKELEVEL
out=$root/$build/mutants

# Share the cores between the mutants that run at once for their compile jobs, so that they
# do not oversubscribe the machine
cores=$(nproc)
build_jobs=${MUTANT_BUILD_JOBS:-$((cores / jobs > 0 ? cores / jobs : 1))}

if [ ! -f "$table" ]; then
  echo "FAIL mutants: $table has not been drawn"
  exit 1
fi

# Prove a surviving mutant equivalent with eqy, gold from the repository and gate from its copy.
# Print the verdict and return non-zero unless every partition was proved.
prove_one() {
  local proof=$1 dir=$2 file=$3 work=$2/equiv start rc status
  rm -rf "$work"
  mkdir -p "$work"
  ln -s "$root" "$work/gold"
  ln -s .. "$work/gate"
  if ! command -v eqy > /dev/null; then
    echo "$proof could not run, eqy is not on PATH"
    return 1
  fi

  # Refuse a proof that never reads the faulty file, which would pass whatever the fault
  if ! grep -q "gate/$file" "$root/$proof" 2> /dev/null; then
    echo "$proof does not read gate/$file"
    return 1
  fi

  # Run one make job, and keep TMPDIR short because abc can hang on a long one
  start=$(date +%s)
  rc=0
  (cd "$work" && TMPDIR=/tmp timeout "$proof_limit" eqy -f "$root/$proof" -d run) > "$work/eqy.log" 2>&1 || rc=$?
  status=$(grep -o 'DONE ([A-Z]*' "$work/eqy.log" | tail -n 1 | sed 's/DONE (//')
  if [ "$rc" = 0 ] && [ "$status" = PASS ]; then
    echo "$proof proved in $(($(date +%s) - start)) s"
  elif [ "$rc" = 124 ]; then
    echo "$proof undecided after $proof_limit s, see $work/eqy.log"
    return 1
  elif [ "$status" = FAIL ]; then
    echo "$proof found a difference, see $work/eqy.log"
    return 1
  else
    echo "$proof ended in error (exit code $rc), see $work/eqy.log"
    return 1
  fi
}

# Print the testbench binary that runs a test, as a make target in tree $2
bench_of() {
  case $1 in
    tb_*) echo "build/unit/${1#tb_}/obj/Vtb" ;;
    lpm_*)
      if sed -n 's/^LPM_TESTS_512 := //p' "$2/dv/tb/lpm_tests.mk" | grep -qw -- "$1"; then
        echo build/lpm512/obj/Vkac_lpm_tb
      else
        echo build/lpm/obj/Vkac_lpm_tb
      fi
      ;;
    flow_*)
      if make -s -C "$2" --no-print-directory flow-small-list | tr ' ' '\n' | grep -qx -- "$1"; then
        echo build/flow16/obj/Vkac_flow_tb
      else
        echo build/flow/obj/Vkac_flow_tb
      fi
      ;;
    macro_*) echo build/top_macro/obj/Vkac_tb ;;
    *) echo build/top/obj/Vkac_tb ;;
  esac
}

# Apply one row to a fresh copy, run its test and classify the outcome
run_one() {
  local id=$1 file line class old new test ci waiver dir at target built result proof verdict proved start took
  start=$(date +%s)
  IFS=$'\t' read -r _ file line class old new test ci waiver < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$root" --exclude='./build' --exclude='./build_*' --exclude=./.git -cf - . | tar -C "$dir" -xf -
  mkdir -p "$dir/build"
  ln -s "$root/$build/cases" "$dir/build/cases"
  ln -s "$root/$build/lpm_cases" "$dir/build/lpm_cases"
  ln -s "$root/$build/flow_cases" "$dir/build/flow_cases"

  # Find the line, which may have moved since the draw
  at=$(awk -v n="$line" 'NR == n { sub(/^[ \t]+/, ""); print }' "$dir/$file")
  if [ "$at" = "$old" ]; then
    at=$line
  else
    at=$(OLD="$old" awk '{ text = $0; sub(/^[ \t]+/, "", text) } text == ENVIRON["OLD"] { print NR }' "$dir/$file")
    if [ "$(echo "$at" | grep -c .)" != 1 ]; then
      echo "$id GONE $test $file:$line: line no longer found" > "$out/$id.result"
      return
    fi
  fi
  NEW="$new" awk -v n="$at" 'NR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next } { print }' \
    "$dir/$file" > "$dir/$file.mutant"
  mv "$dir/$file.mutant" "$dir/$file"

  # Run the one test in the copy
  case $test in
    tb_*) target=build/unit/${test#tb_}/result ;;
    lpm_*) target=build/lpm/$test/result ;;
    flow_*) target=build/flow/$test/result ;;
    *) target=build/top/$test/result ;;
  esac
  built=$(dirname "$(bench_of "$test" "$dir")")/build.ok
  make -C "$dir" --no-print-directory TEST_TIMEOUT="$limit" VL_BUILD_JOBS="$build_jobs" TB_FAST=1 "$target" \
    > "$dir/make.log" 2>&1 || true
  result=$(head -n 1 "$dir/$target" 2>/dev/null || true)

  # Prove a survivor whose last column names a proof
  proof=""
  verdict=""
  proved=no
  if [[ $waiver =~ ^proved\ by\ ([^\ :]+\.eqy): ]]; then
    proof=${BASH_REMATCH[1]}
  fi
  if [ -n "$proof" ] && [ -f "$dir/$built" ] && [[ $result == "PASS $test" ]]; then
    echo "$id survived $test, proving it equivalent with $proof"
    if verdict=$(prove_one "$proof" "$dir" "$file"); then
      proved=yes
    fi
  fi

  took=$(($(date +%s) - start))
  if [ ! -f "$dir/$built" ]; then
    echo "$id BUILD-ERROR $test $file:$at in ${took} s: see $dir/make.log"
  elif [[ $result == *"wall-clock time-out"* ]]; then
    echo "$id TIMEOUT $test $file:$at in ${took} s"
  elif [ "$proved" = yes ]; then
    echo "$id EQUIVALENT $test $file:$at in ${took} s: $verdict"
  elif [ -n "$proof" ] && [[ $result == "PASS $test" ]]; then
    echo "$id SURVIVED $test $file:$at in ${took} s: ${verdict:-$proof gave no verdict}"
  elif [[ $result == "PASS $test" ]]; then
    echo "$id SURVIVED $test $file:$at in ${took} s${waiver:+ (waived: $waiver)}"
  elif [ -z "$result" ]; then
    echo "$id BUILD-ERROR $test $file:$at in ${took} s: no result, see $dir/make.log"
  else
    echo "$id KILLED $test $file:$at in ${took} s: ${result:0:120}"
  fi > "$out/$id.result"

  # Keep the logs, drop the objects
  rm -rf "$dir"/build/*/obj "$dir"/build/unit/*/obj
}
export -f prove_one bench_of run_one
export table out root build build_jobs limit proof_limit
export CCACHE_DIR=${CCACHE_DIR:-$root/$build/ccache}

# Pick the rows of this run. Start the rows on the flow table's testbench early, each paired
# with a shorter row, so that no long build is left to run alone at the end. Unit testbenches
# come last.
mkdir -p "$out"
ids=$(awk -F'\t' -v scope="$scope" -v pick="$*" '
  BEGIN { split(pick, wanted, " "); for (i in wanted) want[wanted[i]] = 1 }
  $1 ~ /^#/ || NF < 7 { next }
  pick != "" && !($1 in want) { next }
  pick == "" && scope != "all" && $8 != "yes" { next }
  $7 ~ /^flow_/ { flow[++flows] = $1; next }
  $7 ~ /^tb_/ { unit[++units] = $1; next }
  { other[++others] = $1 }
  END {
    for (i = 1; i <= units; i++) other[++others] = unit[i]
    for (i = 1; i <= flows || i <= others; i++) {
      if (i <= flows) print flow[i]
      if (i <= others) print other[i]
    }
  }' "$table")
total=$(awk -F'\t' '$1 !~ /^#/ && NF >= 7' "$table" | wc -l)
echo "running $(echo "$ids" | grep -c .) of $total mutants on $jobs jobs (compile jobs per mutant: $build_jobs)"
started=$(date +%s)
if command -v ccache > /dev/null; then
  ccache --zero-stats > /dev/null
fi

# Build each testbench that the rows use once from the unchanged tree, so that the compiler
# cache holds every file that a mutant leaves alone before rows on the same testbench start
# side by side. A failed build here only leaves the cache colder.
benches=$(for id in $ids; do
  bench_of "$(awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$table")" "$root"
done | sort -u | sed "s|^build/|$build/mutants/warm/|")
if [ -n "$benches" ]; then
  echo "building $(echo "$benches" | grep -c .) testbenches unchanged to fill the compiler cache"
  make -C "$root" --no-print-directory -j "$jobs" BUILD="$build/mutants/warm" VL_BUILD_JOBS="$build_jobs" \
    TB_FAST=1 $benches > "$out/warm.log" 2>&1 || true
  rm -rf "$out/warm"
fi
for id in $ids; do rm -f "$out/$id.result"; done
echo "$ids" | grep . | xargs -r -P "$jobs" -n 1 bash -c 'run_one "$1"; cat "$out/$1.result"' _ || true

# Summarize
killed=0; equivalent=0; survived=0; waived=0; other=0
for id in $ids; do
  line=$(cat "$out/$id.result" 2>/dev/null || echo "$id NO-RESULT")
  case $(echo "$line" | awk '{ print $2 }') in
    KILLED) killed=$((killed + 1)) ;;
    EQUIVALENT) equivalent=$((equivalent + 1)) ;;
    SURVIVED) if [[ $line == *"(waived:"* ]]; then waived=$((waived + 1)); else survived=$((survived + 1)); fi ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $other not run to a verdict (build error, time-out or gone), in $(($(date +%s) - started)) s"
if command -v ccache > /dev/null; then
  ccache --print-stats | awk '$1 ~ /^(direct|preprocessed)_cache_hit$/ { hit += $2 } $1 == "cache_miss" { miss = $2 }
    END { printf "mutants: %d of %d compiles taken from the compiler cache\n", hit, hit + miss }'
fi
if [ "$survived" -gt 0 ] || [ "$other" -gt 0 ] || [ "$waived" -gt 2 ]; then
  exit 1
fi
