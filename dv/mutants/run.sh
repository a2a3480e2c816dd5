#!/usr/bin/env bash
# Usage: run.sh UNIT... (the units enabled for mutants). Reads PYTHON, TIMEOUT, JOBS and MUTANT_IDS.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
export PYTHON=${PYTHON:-/tmp/bbk-venv/bin/python}
export TIMEOUT=${TIMEOUT:-900}
jobs=${JOBS:-$(nproc)}

# TABLE CHECKS
[ -f "$table" ] || { echo "mutants: FAILED, $table is missing"; exit 1; }
# Lines that begin with '#' are comments, and the first other line is the header.
rows() { awk -F'\t' '!/^#/ && header++' "$table"; }
bad_rows=$(rows | awk -F'\t' 'NF != 8')
[ -z "$bad_rows" ] || { echo "mutants: FAILED, rows without 8 columns:"; echo "$bad_rows"; exit 1; }
waived=$(rows | awk -F'\t' '$8 ~ /^waived/' | wc -l)
[ "$waived" -le 2 ] || { echo "mutants: FAILED, $waived rows are waived and at most 2 may be"; exit 1; }
bad_waivers=$(rows | awk -F'\t' '$8 ~ /^waived/ && $8 !~ /^waived: ./ {print $1}')
bad_proofs=$(rows | awk -F'\t' '$8 ~ /^equivalent/ && $8 !~ /^equivalent: dv\/mutants\/eqy\/[^ ]+\.eqy$/ {print $1}')
[ -z "$bad_proofs" ] || { echo "mutants: FAILED, status must read 'equivalent: dv/mutants/eqy/<id>.eqy':" $bad_proofs; exit 1; }
[ -z "$bad_waivers" ] || { echo "mutants: FAILED, waived without a reason (status must read 'waived: <reason>'):" $bad_waivers; exit 1; }
bad_open=$(rows | awk -F'\t' '$8 ~ /^open/ && $8 !~ /^open: ./ {print $1}')
[ -z "$bad_open" ] || { echo "mutants: FAILED, open without a reason (status must read 'open: <reason>'):" $bad_open; exit 1; }

if [ $# -eq 0 ]; then
  echo "mutants: no unit is enabled in MUTANT_UNITS, so no mutant was run"
  exit 0
fi
ids=()
for unit in "$@"; do
  unit_ids=$(rows | awk -F'\t' -v unit="$unit" '$2 == unit {print $1}')
  [ -n "$unit_ids" ] || { echo "mutants: FAILED, no rows for enabled unit $unit"; exit 1; }
  ids+=($unit_ids)
done

# ONE OR MORE IDS
# MUTANT_IDS narrows the run to the named rows of the enabled units.
if [ -n "${MUTANT_IDS:-}" ]; then
  picked=()
  for id in ${MUTANT_IDS//,/ }; do
    printf '%s\n' "${ids[@]}" | grep -qx "$id" || { echo "mutants: FAILED, $id is not a row of an enabled unit"; exit 1; }
    picked+=("$id")
  done
  ids=("${picked[@]}")
fi

# COMPILER CACHE
# Every mutant rebuilds its unit testbench from a copy of the sources. A one-line
# change leaves most of the generated C++ as it was, so ccache serves those objects.
# The cache lives in build/ so that a run needs no home directory.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$PWD/build/ccache CCACHE_BASEDIR=$PWD CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  ccache --zero-stats > /dev/null
else
  echo "mutants: ccache is not on PATH, so every mutant compiles in full"
fi

# COPY OF THE SOURCES
copy_sources() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv Makefile "$1"/
  [ -d sw ] && cp -r sw "$1"/
  return 0
}
export -f copy_sources

# ONE MUTANT
# The copy holds the repository's rtl/, dv/, sw/ and Makefile with the one line
# changed. A check failure or watchdog in the row's test kills the mutant.
run_one() {
  local id=$1 unit file line old new test status dir outcome result
  IFS=$'\t' read -r _ unit file line old new test status < <(rows | awk -F'\t' -v id="$id" '$1 == id')
  dir=build/mutants/$id
  copy_sources "$dir"
  if ! OLD=$old NEW=$new awk -v target="$line" '
      NR == target {
        at = index($0, ENVIRON["OLD"])
        if (at == 0) missing = 1
        else $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
      }
      { print }
      END { exit missing || NR < target ? 3 : 0 }' "$file" > "$dir/$file"; then
    outcome="not applied"
  elif [[ "$status" == equivalent:* ]]; then
    # EQUIVALENCE PROOF
    # The proof reads the untouched RTL from gold/ and the changed copy from
    # rtl/. Only a completed proof counts, and a time-out or crash fails.
    proof=${status#equivalent: }
    mkdir -p "$dir/gold"
    cp -r rtl dv "$dir/gold"/
    if [ ! -f "$proof" ]; then outcome="proof missing"
    elif (cd "$dir" && timeout "$PROOF_TIMEOUT" eqy -j 4 -f -d eqy "gold/$proof") > "$dir.log" 2>&1 \
        && grep -q 'DONE (PASS' "$dir.log"; then outcome=equivalent
    else outcome="proof failed"; fi
  else
    make -C "$dir" --no-print-directory PYTHON="$PYTHON" TIMEOUT="$TIMEOUT" BBK_COVERAGE=0 "$test" > "$dir.log" 2>&1 || true
    result=$dir/build/${test%%-*}/${test#*-}.result
    if [ ! -f "$result" ]; then outcome="did not run"
    else
      case $(cat "$result") in
        PASS*) outcome=survived ;;
        "FAIL check"*) outcome=killed ;;
        "FAIL build"*) outcome="build error" ;;
        "FAIL timeout"*) outcome=timeout ;;
        *) outcome="did not run" ;;
      esac
    fi
  fi
  echo "$outcome" > "$dir.outcome"
}
export -f run_one
export table
export -f rows
export PROOF_TIMEOUT=${PROOF_TIMEOUT:-900}

mkdir -p build/mutants

# BASELINE
# Every test named by a row runs first on an unchanged copy and must pass there,
# or a mutant would count as killed by a test that fails anyway. The baseline
# builds also fill the compiler cache before the mutants start.
tests=$(for id in "${ids[@]}"; do rows | awk -F'\t' -v id="$id" '$1 == id && $8 !~ /^equivalent/ {print $7}'; done | sort -u)
baseline=build/mutants/baseline
if [ -n "$tests" ]; then
  copy_sources "$baseline"
  make -C "$baseline" --no-print-directory -k -j"$jobs" PYTHON="$PYTHON" TIMEOUT="$TIMEOUT" BBK_COVERAGE=0 \
    SUMMARY_ONLY=1 $tests > "$baseline.log" 2>&1 || true
  failed_tests=
  for test in $tests; do
    grep -qs '^PASS' "$baseline/build/${test%%-*}/${test#*-}.result" || failed_tests="$failed_tests $test"
  done
  if [ -n "$failed_tests" ]; then
    echo "mutants: FAILED, these tests fail without a mutant (see $baseline.log):$failed_tests"
    exit 1
  fi
fi

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# TABLE
echo
echo "Mutants: each row is a deliberate bug, applied to its own copy of the RTL in build/mutants/<id>/."
echo "The committed RTL is never changed. A row passes when its test fails (killed) or its eqy proof passes (equivalent)."
printf '%-5s %-10s %-14s %-12s %-28s %s\n' id unit test outcome "file:line" "old -> new"
failed=0
killed=0
proved=0
waived=0
open=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ unit file line old new test status < <(rows | awk -F'\t' -v id="$id" '$1 == id')
  outcome=$(cat "build/mutants/$id.outcome" 2>/dev/null || echo "did not run")
  if [ "$outcome" = killed ]; then killed=$((killed + 1))
  elif [ "$outcome" = equivalent ]; then proved=$((proved + 1))
  elif [[ "$status" == waived* ]]; then outcome="$outcome, $status"; waived=$((waived + 1))
  # A survivor still waiting for its test or proof is a listed known issue.
  elif [[ "$status" == open:* && "$outcome" == survived ]]; then outcome="survived, known issue"; open=$((open + 1))
  else failed=$((failed + 1)); fi
  printf '%-5s %-10s %-14s %-12s %-28s %s -> %s\n' "$id" "$unit" "$test" "$outcome" "$file:$line" "$old" "$new"
done
if [ -n "${OBJCACHE:-}" ]; then
  ccache --print-stats | awk -F'\t' '$1 == "direct_cache_hit" || $1 == "preprocessed_cache_hit" {hit += $2}
    $1 == "cache_miss" {miss = $2} END {printf "mutants: compiler cache %d hits, %d misses\n", hit, miss}'
fi
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $open open known issues, $failed not killed of ${#ids[@]} (units: $*)"
[ "$failed" -eq 0 ]
