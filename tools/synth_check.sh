#!/usr/bin/env bash
# usage: synth_check.sh REPORT
# fails on a missing report or section and on negative setup slack by the
# layout estimate; the slack at ideal clocks, before the buffers of the
# layout, is printed as a figure only
set -u

report=$1
sections=("results" "estimate" "area" "ideal worst slack" "ideal total negative slack"
  "ideal paths" "ideal worst path" "cells")

if [ ! -s "$report" ]; then
  echo "ERROR: no synthesis report $report"
  exit 1
fi

section() {
  awk -v want="== $1" '$0 == want { on = 1; next } /^== / { on = 0 } on' "$report"
}

for name in "${sections[@]}"; do
  if ! section "$name" | grep -q '[^[:space:]]'; then
    echo "ERROR: report section '$name' missing or empty"
    exit 1
  fi
done

estimate=$(section "estimate" | awk '/^Path from .* slack -?[0-9.]+$/ {
  v = $NF + 0; if (n == 0 || v < m) m = v; n++ } END { if (n) print m }')
ideal=$(section "ideal worst slack" | awk '/^worst slack/ { print $3 }')
tns=$(section "ideal total negative slack" | awk '/^tns/ { print $2 }')
area=$(section "area" | awk '/^area/ { print $2 }')
cells=$(section "results" | awk '/^cells/ { print $2 }')

for value in estimate ideal tns area cells; do
  if [ -z "${!value}" ]; then
    echo "ERROR: no $value figure in $report"
    exit 1
  fi
done

echo "FIGURE synth_slack_ps $estimate"
echo "FIGURE synth_area_um2 $area"
echo "FIGURE synth_cells $cells"
echo "FIGURE synth_ideal_slack_ps $ideal"
echo "FIGURE synth_ideal_tns_ps $tns"

if awk -v e="$estimate" 'BEGIN { exit !(e < 0) }'; then
  echo "ERROR: negative setup slack $estimate ps by the layout estimate"
  section "estimate" | grep '^Path from .* slack -' | head -n 5
  exit 1
fi
