#!/usr/bin/env bash
# usage: summary.sh FIGURES STATUS...
set -u

figures=$1
shift
passed=0
failed=0
known_failed=0
known_passed=0

mkdir -p "$(dirname "$figures")"
: >"$figures"

echo
echo "Summary"
for status in "$@"; do
  dir=$(dirname "$status")
  if [ ! -s "$status" ]; then
    printf '%-11s %s (no verdict)\n' FAIL "$dir"
    failed=$((failed + 1))
    continue
  fi
  read -r result name seconds reason <"$status"
  printf '%-11s %-44s %5ss  %s\n' "$result" "$name" "$seconds" "$reason"
  case $result in
    PASS) passed=$((passed + 1)) ;;
    KNOWN-FAIL) known_failed=$((known_failed + 1)) ;;
    KNOWN-PASS) known_passed=$((known_passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  if [ -f "$dir/log" ]; then
    grep '^FIGURE ' "$dir/log" | sed "s/^FIGURE /$name /" >>"$figures"
  fi
done

if [ -s "$figures" ]; then
  echo
  echo "Figures ($figures)"
  cat "$figures"
fi

echo
if [ $((known_failed + known_passed)) -gt 0 ]; then
  echo "known issues: $known_failed still failing, $known_passed now passing"
  if [ $known_passed -gt 0 ]; then
    echo "known issues that now pass can leave dv/known_issues.txt"
  fi
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
