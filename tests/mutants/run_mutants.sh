#!/usr/bin/env bash
# Mutation run: apply each fault of tests/mutants/mutants.tsv to its own copy of the repository
# (build/mutants/<id>/), run the row's test there, and check the outcome against the table.
# Usage: run_mutants.sh [id ...]   (no id: every row). MUT_JOBS, MUT_TIMEOUT, MUT_TABLE override.
# A row marked equivalent is proved by tests/mutants/eqy/<id>.sh <repository> <mutant copy>
# (eqy or a Yosys equivalence script), which exits 0 when the two designs are equivalent.
set -u
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
TABLE=${MUT_TABLE:-$ROOT/tests/mutants/mutants.tsv}
OUT=$ROOT/build/mutants
JOBS=${MUT_JOBS:-8}
TIMEOUT=${MUT_TIMEOUT:-900}
export ROOT TABLE OUT TIMEOUT

rows() { awk -F'\t' '!/^#/ && $1 != "id" && NF' "$TABLE"; }

# One mutant: copy, check the old text, apply the new text, run the test or the proof.
# Writes "<id> <table status> <outcome> <detail>" to <copy>.result; outcome is KILLED,
# SURVIVED, PROVED, UNPROVED or ERROR.
run_one() {
  local id=$1 row file line class old new test status note dir log rc
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  IFS=$'\t' read -r _ file line class old new test status note <<< "$row"
  dir=$OUT/$id; log=$OUT/$id.log
  res() { echo "$id $status $1 $2" > "$OUT/$id.result"; echo "$id: $1 ($2)"; }
  rm -rf "$dir" "$OUT/$id.result"; mkdir -p "$dir"
  rsync -a --delete --exclude=/build --exclude=/.git --exclude=__pycache__ \
      --exclude=.pytest_cache "$ROOT"/ "$dir"/ || { res ERROR rsync; return; }
  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    res ERROR "stale table: $file:$line does not hold the old text"; return
  fi
  NEWTEXT=$new awk -v n="$line" 'NR == n {print ENVIRON["NEWTEXT"]; next} {print}' \
      "$ROOT/$file" > "$dir/$file"
  [ "$(diff "$ROOT/$file" "$dir/$file" | grep -c '^[<>]')" = 2 ] || { res ERROR "apply"; return; }
  if [ "$status" = equivalent ]; then
    # the proof reads the original from the repository and the mutant from the copy
    (cd "$dir" && timeout "$TIMEOUT" bash "$ROOT/tests/mutants/eqy/$id.sh" "$ROOT" "$dir") \
        > "$log" 2>&1; rc=$?
    if [ $rc -eq 0 ]; then res PROVED "tests/mutants/eqy/$id.sh"; else res UNPROVED "rc=$rc"; fi
    return
  fi
  timeout "$TIMEOUT" make -C "$dir" --no-print-directory BUILD=build JOBS=1 "$test" > "$log" 2>&1
  rc=$?
  # A kill needs the test's own verdict: $fatal (checks, watchdog) or a failed assertion.
  if [ $rc -eq 124 ]; then res ERROR "wall-clock timeout ${TIMEOUT}s"
  elif grep -q 'BUILD FAIL' "$log"; then res ERROR "build failed"
  elif grep -q 'KNOWN FAIL' "$log"; then res ERROR "test listed as known failure"
  elif [ $rc -eq 0 ] && grep -q 'TEST PASSED' "$log"; then res SURVIVED "$test passed"
  elif [ $rc -ne 0 ] && grep -q 'FAIL (rc=' "$log" &&
       grep -Eq '%Fatal|Assertion failed|%Error: .*\.sv:' "$log"; then
    res KILLED "$(grep -Em1 '%Fatal|Assertion failed|%Error: .*\.sv:' "$log" | cut -c1-160)"
  # a companion block's top test: its bench ($fatal, watchdog, assertions) or the scoreboard
  elif [ $rc -ne 0 ] && grep -Eq '^top [a-z]+ .*: FAIL$' "$log" &&
       grep -Eq 'TEST FAILED|%Fatal|Assertion failed|%Error: .*\.sv:' "$log"; then
    res KILLED "$(grep -Em1 'TEST FAILED|%Fatal|Assertion failed|%Error: .*\.sv:' "$log" | cut -c1-160)"
  else res ERROR "test did not run to a verdict (rc=$rc)"
  fi
}
export -f run_one

mkdir -p "$OUT"
ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(rows | cut -f1)
start=$(date +%s)
printf '%s\n' "${ids[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_one "$1"' _ {}

# Verdict: every killed row killed, every equivalent row proved, at most two waivers with reasons.
fail=0
n_waived=$(rows | awk -F'\t' '$8 == "waived"' | wc -l)
# per block (tests/mutants/blocks.txt): its control and datapath row counts
while IFS=$'\t' read -r name folder want_ctl want_dp; do
  n_ctl=$(rows | awk -F'\t' -v d="$folder" '{f = $2; sub(/\/[^\/]*$/, "", f)} f == d && $4 == "control"' | wc -l)
  n_dp=$(rows | awk -F'\t' -v d="$folder" '{f = $2; sub(/\/[^\/]*$/, "", f)} f == d && $4 == "datapath"' | wc -l)
  if [ "$n_ctl" -ne "$want_ctl" ] || [ "$n_dp" -ne "$want_dp" ]; then
    echo "FAIL: $name rows: $n_ctl control and $n_dp datapath, $want_ctl and $want_dp expected"; fail=1
  fi
done < <(grep -v '^#' "$ROOT/tests/mutants/blocks.txt" | awk 'NF')
n_rows=$(rows | wc -l)
n_blocks=$(grep -v '^#' "$ROOT/tests/mutants/blocks.txt" | awk 'NF {n += $3 + $4} END {print n + 0}')
[ "$n_rows" -eq "$n_blocks" ] || { echo "FAIL: $n_rows rows, blocks.txt names $n_blocks"; fail=1; }
[ "$n_waived" -le 2 ] || { echo "FAIL: $n_waived waived rows, at most 2 allowed"; fail=1; }
rows | awk -F'\t' '$8 == "waived" && $9 == "" {exit 1}' || { echo "FAIL: waiver without reason"; fail=1; }
declare -A count
for id in "${ids[@]}"; do
  read -r _ status outcome detail < "$OUT/$id.result" 2>/dev/null || {
    echo "FAIL $id: no result"; fail=1; continue; }
  count[$outcome]=$(( ${count[$outcome]:-0} + 1 ))
  case "$status/$outcome" in
    killed/KILLED | equivalent/PROVED | waived/SURVIVED) ;;
    *) echo "FAIL $id: table says $status, outcome $outcome: $detail"; fail=1 ;;
  esac
done
echo "mutants: ${#ids[@]} run in $(( $(date +%s) - start ))s:" \
  "killed ${count[KILLED]:-0}, proved equivalent ${count[PROVED]:-0}," \
  "survived ${count[SURVIVED]:-0} (waived $n_waived), errors ${count[ERROR]:-0}"
[ $fail -eq 0 ] && echo "mutants: PASS" || echo "mutants: FAIL"
exit $fail
