#!/usr/bin/env bash
# =============================================================================
# run_top.sh : run the top-level cases and tally their results
# =============================================================================

set -u

binary=$1
group=$2
known_list=$3
build=$4
jobs=${TOP_JOBS:-4}
case_timeout=${TOP_CASE_TIMEOUT:-1200}
logs=$build/logs
mkdir -p "$logs"

# case list from the binary itself
if ! cases=$("$binary" +list=$group); then
  echo "top: the testbench could not list its cases"
  echo "top: 0 passed, 1 failed"
  exit 1
fi
if [ -z "$cases" ]; then
  echo "top: no $group cases"
  echo "top: 0 passed, 1 failed"
  exit 1
fi

# one process per case, fixed seeds, random initial state
run_case() {
  local name=$1
  timeout "$case_timeout" "$binary" +test="$name" +verilator+rand+reset+2 +verilator+seed+7 \
    > "$logs/$name.log" 2>&1
  echo $? > "$logs/$name.rc"
}

running=0
for name in $cases; do
  run_case "$name" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# verdicts, with listed known issues reported but not counted as failures
passed=0
failed=0
known=0
for name in $cases; do
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo 255)
  verdict=$(grep -E '^(PASS|FAIL) ' "$logs/$name.log" | tail -n 1)
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_list" 2>/dev/null)
  if [ "$rc" = 0 ] && [[ $verdict == PASS* ]]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "PASS  $name (still listed in $(basename "$known_list"))"
    else
      echo "PASS  $name"
    fi
    continue
  fi
  if [ -z "$verdict" ]; then
    if [ "$rc" = 124 ]; then
      verdict="FAIL $name: no verdict within ${case_timeout} s"
    else
      verdict="FAIL $name: exit code $rc without a verdict (see $logs/$name.log)"
    fi
  fi
  if [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN $name: $reason"
    echo "      ${verdict#FAIL $name: }"
  else
    failed=$((failed + 1))
    echo "FAIL  ${verdict#FAIL }"
  fi
done

echo "top: $known known failures listed in $(basename "$known_list")"
echo "top: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
