#!/usr/bin/env bash
# usage: run_check.sh NAME DIR COMMAND [test]
set -u

name=$1
dir=$2
command=$3
mode=${4:-check}
known_issues=dv/known_issues.txt
limit=${CHECK_TIMEOUT:-900}
error_pattern='^(\[[^]]*\] )?(%Error|%Fatal|ERROR|FATAL|Error:|Fatal:)|[Aa]ssertion failed'

mkdir -p "$dir"
log=$dir/log
start=$SECONDS
timeout "$limit" bash -c "$command" >"$log" 2>&1
code=$?
seconds=$((SECONDS - start))

reason=
case $code in
  0) ;;
  124) reason="timed out after ${limit} s" ;;
  127) reason="command not found" ;;
  *) reason="exit code $code" ;;
esac
if [ -z "$reason" ] && [ "$mode" = test ] && ! grep -Fxq 'TEST PASSED' "$log"; then
  reason="no TEST PASSED line"
fi
if [ -z "$reason" ] && grep -Eq "$error_pattern" "$log"; then
  reason="error line in log"
fi

known=no
if [ -f "$known_issues" ] && grep -Eq "^[[:space:]]*${name}[[:space:]]*(#|$)" "$known_issues"; then
  known=yes
fi

if [ -z "$reason" ]; then
  result=PASS
  [ $known = yes ] && result=KNOWN-PASS
else
  result=FAIL
  [ $known = yes ] && result=KNOWN-FAIL
fi

printf '%s %s %s %s\n' "$result" "$name" "$seconds" "$reason" >"$dir/status"
printf '%-11s %-44s %5ss  %s\n' "$result" "$name" "$seconds" "$reason"
if [ "$result" = FAIL ]; then
  grep -E -m 5 "$error_pattern" "$log" | sed 's/^/    /'
  printf '    log: %s\n' "$log"
fi
exit 0
