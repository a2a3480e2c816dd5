#!/usr/bin/env bash
# Usage: run.sh UNIT... (the units enabled for mutants). Reads PYTHON, TIMEOUT and JOBS.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
export PYTHON=${PYTHON:-/tmp/bbk-venv/bin/python}
export TIMEOUT=${TIMEOUT:-900}
jobs=${JOBS:-$(nproc)}

# TABLE CHECKS
[ -f "$table" ] || { echo "mutants: FAILED, $table is missing"; exit 1; }
bad_rows=$(awk -F'\t' 'NR > 1 && NF != 8' "$table")
[ -z "$bad_rows" ] || { echo "mutants: FAILED, rows without 8 columns:"; echo "$bad_rows"; exit 1; }
waived=$(awk -F'\t' 'NR > 1 && $8 ~ /^waived/' "$table" | wc -l)
[ "$waived" -le 2 ] || { echo "mutants: FAILED, $waived rows are waived and at most 2 may be"; exit 1; }
bad_waivers=$(awk -F'\t' 'NR > 1 && $8 ~ /^waived/ && $8 !~ /^waived: ./ {print $1}' "$table")
[ -z "$bad_waivers" ] || { echo "mutants: FAILED, waived without a reason (status must read 'waived: <reason>'):" $bad_waivers; exit 1; }

if [ $# -eq 0 ]; then
  echo "mutants: no unit is enabled in MUTANT_UNITS, so no mutant was run"
  exit 0
fi
ids=()
for unit in "$@"; do
  unit_ids=$(awk -F'\t' -v unit="$unit" 'NR > 1 && $2 == unit {print $1}' "$table")
  [ -n "$unit_ids" ] || { echo "mutants: FAILED, no rows for enabled unit $unit"; exit 1; }
  ids+=($unit_ids)
done

# ONE MUTANT
# The copy holds the repository's rtl/, dv/, sw/ and Makefile with the one line
# changed. A check failure or watchdog in the row's test kills the mutant.
run_one() {
  local id=$1 unit file line old new test status dir outcome result
  IFS=$'\t' read -r _ unit file line old new test status < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=build/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv Makefile "$dir"/
  [ -d sw ] && cp -r sw "$dir"/
  if ! OLD=$old NEW=$new awk -v target="$line" '
      NR == target {
        at = index($0, ENVIRON["OLD"])
        if (at == 0) missing = 1
        else $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
      }
      { print }
      END { exit missing || NR < target ? 3 : 0 }' "$file" > "$dir/$file"; then
    outcome="not applied"
  else
    make -C "$dir" --no-print-directory PYTHON="$PYTHON" TIMEOUT="$TIMEOUT" "$test" > "$dir.log" 2>&1 || true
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

mkdir -p build/mutants
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# TABLE
echo
echo "Mutants: each row is a deliberate bug, applied to its own copy of the RTL in build/mutants/<id>/."
echo "The committed RTL is never changed. A row passes only when its test fails (killed)."
printf '%-5s %-10s %-14s %-12s %-28s %s\n' id unit test outcome "file:line" "old -> new"
failed=0
killed=0
waived=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ unit file line old new test status < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  outcome=$(cat "build/mutants/$id.outcome" 2>/dev/null || echo "did not run")
  if [ "$outcome" = killed ]; then killed=$((killed + 1))
  elif [[ "$status" == waived* ]]; then outcome="$outcome, $status"; waived=$((waived + 1))
  else failed=$((failed + 1)); fi
  printf '%-5s %-10s %-14s %-12s %-28s %s -> %s\n' "$id" "$unit" "$test" "$outcome" "$file:$line" "$old" "$new"
done
echo "mutants: $killed killed, $waived waived, $failed not killed of ${#ids[@]} (units: $*)"
[ "$failed" -eq 0 ]
