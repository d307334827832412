#!/usr/bin/env bash
# =============================================================================
# run_top.sh : run the top-level cases and tally their results
# =============================================================================

set -u

binary=$1
group=$2
known_list=$3
build=$4
fault_binary=${5:-}
jobs=${TOP_JOBS:-4}
# The testbench's cycle watchdog ends a hung case. A wall-clock limit can fire
# on a loaded machine, so there is none unless TOP_CASE_TIMEOUT sets one.
case_timeout=${TOP_CASE_TIMEOUT:-0}
# cycles of every case in the last full run, for the order of the cases
cycle_list=$(dirname "$0")/case_cycles.txt
logs=$build/logs
mkdir -p "$logs"
source "$(dirname "$0")/run_slots.sh"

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

# cases named for this run, or left out of it
# A name the list does not hold fails the run, because a case renamed or
# moved to another list would otherwise run without notice, or not at all.
if [ -n "${TOP_ONLY:-}" ]; then
  for name in $TOP_ONLY; do
    if ! grep -qx -- "$name" <<< "$cases"; then
      echo "top: $name, to be run, is not a $group case"
      echo "top: 0 passed, 1 failed"
      exit 1
    fi
  done
  cases=$(printf '%s\n' $TOP_ONLY | sort -u)
  echo "top: only these $group cases: $(echo $cases)"
fi
if [ -n "${TOP_SKIP:-}" ]; then
  for name in $TOP_SKIP; do
    if ! grep -qx -- "$name" <<< "$cases"; then
      echo "top: $name, to be left out, is not a $group case"
      echo "top: 0 passed, 1 failed"
      exit 1
    fi
  done
  cases=$(grep -vx $(printf -- '-e %s ' $TOP_SKIP) <<< "$cases")
  echo "top: left out of this run: $(echo $TOP_SKIP)"
  if [ -z "$cases" ]; then
    echo "top: every $group case is left out"
    echo "top: 0 passed, 1 failed"
    exit 1
  fi
fi

# the fault cases, from the build with the fault injector
fault_cases=""
if [ -n "$fault_binary" ]; then
  fault_group=fault
  [ "$group" = long ] && fault_group=fault-long
  if ! fault_cases=$("$fault_binary" +list=$fault_group) || [ -z "$fault_cases" ]; then
    echo "top: the fault build could not list its cases"
    echo "top: 0 passed, 1 failed"
    exit 1
  fi
  fault_cases=$(echo $fault_cases)
fi

# one process per case, fixed seeds, random initial state
run_case() {
  local name=$1
  local program=$binary
  case " $fault_cases " in *" $name "*) program=$fault_binary ;; esac
  local limit=()
  [ "$case_timeout" -gt 0 ] && limit=(timeout "$case_timeout")
  "${limit[@]}" "$program" +test="$name" +verilator+rand+reset+2 +verilator+seed+7 \
    > "$logs/$name.log" 2>&1
  echo $? > "$logs/$name.rc"
}

# Longest first, so that the run does not end on one long case. A case the
# list does not hold yet counts as long. A planted-bug run takes the shortest
# first instead, because its first failure ends it.
order=r
[ "${TOP_FAIL_FAST:-0}" = 1 ] && order=""
cases=$(printf '%s\n' $fault_cases $cases |
  awk -v faults=" $fault_cases " 'FILENAME == ARGV[1] { cycles[$1] = $2; next }
    { n = ($1 in cycles) ? cycles[$1] : 1e12
      if (index(faults, " " $1 " ")) n *= 1.4
      printf "%.0f %s\n", n, $1 }' <(grep -v '^#' "$cycle_list" 2>/dev/null) - |
  sort -s -k1,1n$order | cut -d' ' -f2)

# test-top and test-top-long share the log folder and may run at once, so
# each run clears and reads only the results of its own cases
results=()
for name in $cases; do
  results+=("$logs/$name.rc")
done
rm -f "${results[@]}"

# TOP_FAIL_FAST=1 (planted-bug runs) starts no case after the first failure
# and stops the cases still running
failed_early() {
  [ "${TOP_FAIL_FAST:-0}" = 1 ] && grep -qvx 0 "${results[@]}" 2>/dev/null
}

slots_open "$jobs"
for name in $cases; do
  failed_early && break
  slot_take
  failed_early && break
  run_case "$name" &
done
while [ "$(slots_running)" -gt 0 ]; do
  if failed_early; then
    for job in $(jobs -rp); do pkill -P "$job" 2>/dev/null; done
  fi
  wait -n
  slots_trim
done
slots_wait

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
