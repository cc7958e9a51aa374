#!/usr/bin/env bash
# usage: test_summary.sh RESULT_DIR KNOWN_FAILING_FILE TEST...
# a test passes when its run exited 0 and the bench's last verdict line is PASS
set -u
dir=$1
known_file=$2
shift 2

passed=0
failed=0
unexpected=0
for name in "$@"; do
  log=$dir/$name.log
  rc_file=$dir/$name.rc
  reason=
  if [[ ! -s $log || ! -s $rc_file ]]; then
    reason="no log or exit status"
  else
    rc=$(<"$rc_file")
    verdict=$(grep -oE '^(PASS|FAIL)\b' "$log" | tail -n 1)
    if [[ $rc == 124 ]]; then
      reason="timed out"
    elif [[ $rc != 0 ]]; then
      reason="exit status $rc"
    elif [[ $verdict != PASS ]]; then
      reason="no final PASS line"
    fi
  fi

  known=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_file" 2>/dev/null)
  if [[ -z $reason ]]; then
    passed=$((passed + 1))
    if [[ -n $known ]]; then
      echo "PASS  $name (listed as known failing)"
    else
      echo "PASS  $name"
    fi
  else
    failed=$((failed + 1))
    if [[ -n $known ]]; then
      echo "FAIL  $name: $reason (known: $known)"
    else
      echo "FAIL  $name: $reason, see $log"
      unexpected=$((unexpected + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[[ $unexpected -eq 0 ]]
