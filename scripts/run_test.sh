#!/usr/bin/env bash
# Run one test, or summarize the results of a test run
#
#   run_test.sh <name> <output dir> <timeout seconds>
#   run_test.sh --summary <output dir> <known-fail list> <name>...
set -uo pipefail

# Summarize every result against the known-fail list
if [ "${1:-}" = "--summary" ]; then
  out=$2
  known_list=$3
  shift 3
  declare -A known=()
  declare -A pattern=()
  status=0
  if [ -f "$known_list" ]; then
    while IFS= read -r line; do
      case "$line" in '' | '#'*) continue ;; esac
      name=${line%% | *}
      rest=${line#"$name | "}
      match=${rest%% | *}
      reason=${rest#"$match | "}
      grep -Eq -- "$match" </dev/null 2>/dev/null
      valid=$?
      if [ "$name" = "$line" ] || [ "$match" = "$rest" ] || [ -z "$reason" ] || [ $valid -eq 2 ]; then
        echo "$known_list: $name needs a test name, a failing line pattern and a reason"
        status=1
        continue
      fi
      known[$name]=$reason
      pattern[$name]=$match
    done <"$known_list"
  fi
  passed=0
  failed=0
  unexpected=()
  known_failing=()
  known_passing=()
  declare -A ran=()
  for name in "$@"; do
    ran[$name]=1
    result=$(cut -d' ' -f1 "$out/$name.result" 2>/dev/null || echo MISSING)
    if [ "$result" = PASS ]; then
      passed=$((passed + 1))
      [ -n "${known[$name]+x}" ] && known_passing+=("$name")
    else
      failed=$((failed + 1))

      # Count a listed test as known only if it failed, not timed out, and
      # every FAIL line and failed assertion of its log matches its pattern
      failing=$(grep -E '^FAIL |%Error: .*Assertion failed in ' "$out/$name.log" 2>/dev/null)
      other=2
      if [ -n "${known[$name]+x}" ] && [ "$result" = FAIL ] && [ -n "$failing" ]; then
        grep -Evq -- "${pattern[$name]}" <<<"$failing"
        other=$?
      fi
      if [ $other -eq 1 ]; then
        known_failing+=("$name ($result): ${known[$name]}")
      elif [ -n "${known[$name]+x}" ]; then
        unexpected+=("$name ($result, not the listed failure ${pattern[$name]}), log $out/$name.log")
      else
        unexpected+=("$name ($result), log $out/$name.log")
      fi
    fi
  done
  for name in "${!known[@]}"; do
    [ -z "${ran[$name]+x}" ] && echo "$known_list lists $name, which is not a test"
  done
  # List the slowest tests, because their builds set the time of make test
  echo "slowest tests, each with its build or its wait for a shared build:"
  for name in "$@"; do
    [ -f "$out/$name.result" ] && echo "$(cut -d' ' -f3 "$out/$name.result" | tr -d s) $name"
  done | sort -rn | head -10 | awk '{ printf "  %6d s  %s\n", $1, $2 }'

  # List the largest CPU users, because the tests share the cores
  echo "most CPU time, each with the shared build it made, if any:"
  for name in "$@"; do
    [ -f "$out/$name.result" ] && echo "$(cut -d' ' -f7 "$out/$name.result" | tr -d s) $name"
  done | sort -rn | awk '{ total += $1 } NR <= 10 { printf "  %6d s  %s\n", $1, $2 }
    END { printf "  %6d s  in all\n", total }'
  for line in "${known_passing[@]}"; do echo "known failing test now passes: $line"; done
  for line in "${known_failing[@]}"; do echo "known failing: $line"; done
  for line in "${unexpected[@]}"; do echo "failed: $line"; done
  echo "$passed passed, $failed failed"
  [ $# -eq 0 ] && { echo "no tests ran"; exit 1; }
  [ ${#unexpected[@]} -gt 0 ] && status=1
  exit $status
fi

# Build and run one test with a wall-clock limit
name=$1
out=$2
limit=$3
log=$out/$name.log
rm -rf "${out:?}/$name" "$out/$name.result"
mkdir -p "$out/$name"
start=$SECONDS
timeout "$limit" bash -o pipefail "$out/$name.sh" >"$log" 2>&1 </dev/null
code=$?
seconds=$((SECONDS - start))

# Add up the user and system time of the test's processes. times must run in
# this shell, because a subshell has no children.
times >"$out/$name/times"
cpu=$(tail -1 "$out/$name/times" | awk '{
  total = 0
  for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
  printf "%d", total }')

# Pass only on exit 0 with the pass line and no fail line
if [ $code -eq 124 ]; then
  result=TIMEOUT
elif [ $code -eq 0 ] && grep -qx "PASS $name" "$log" && ! grep -q '^FAIL ' "$log"; then
  result=PASS
else
  result=FAIL
fi
echo "$result $name ${seconds}s exit $code cpu ${cpu}s" | tee "$out/$name.result"
[ "$result" = PASS ]
