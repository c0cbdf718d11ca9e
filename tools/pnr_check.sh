#!/usr/bin/env bash
# usage: pnr_check.sh DIR TOP TIMEOUT SUMMARY
set -u

dir=$1
top=$2
timeout=$3
summary=$4
logs=$dir/logs/asap7/$top/base
reports=$dir/reports/asap7/$top/base
corners="WC BC"
errors=()
paths=()

fail() {
  errors+=("$1")
}

# json metric by name, empty if missing
metric() {
  python3 - "$1" "$2" <<'EOF' 2>/dev/null
import json, sys
try:
    value = json.load(open(sys.argv[1])).get(sys.argv[2])
except (OSError, ValueError):
    value = None
if isinstance(value, (int, float)):
    print(value)
EOF
}

# report section body
section() {
  awk -v want="== $1" '$0 == want { on = 1; next } /^== / { on = 0 } on' "$reports/6_finish_corners.rpt"
}

# flow verdict and run time
minutes=
if [ -s "$dir/flow_seconds" ]; then
  minutes=$(awk '{ printf "%.1f", $1 / 60 }' "$dir/flow_seconds")
fi
if [ ! -s "$dir/flow_status" ]; then
  fail "no layout run (synthesis failed)"
else
  code=$(cat "$dir/flow_status")
  if [ "$code" = 124 ]; then
    fail "layout stopped after $timeout s"
  elif [ "$code" != 0 ]; then
    fail "flow exit code $code"
    grep -E '^\[ERROR|^Error|Error [0-9]+$' "$dir/flow.log" | head -n 5
  fi
fi

# largest resident size of any flow step, as the flow's step logs give it
memory_gb=$(grep -ho 'Peak memory: [0-9]*KB' "$logs"/*.log 2>/dev/null |
  awk '{ v = $3 + 0; if (v > m) m = v } END { if (m) printf "%.1f", m / 1048576 }')

# cells, area and router violations
cells=$(metric "$logs/6_report.json" finish__design__instance__count__stdcell)
macros=$(metric "$logs/6_report.json" finish__design__instance__count__macros)
area=$(metric "$logs/6_report.json" finish__design__instance__area)
drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
[ -n "$area" ] && area=$(printf '%.0f' "$area")
[ -s "$dir/6_final.v" ] || fail "no routed netlist $dir/6_final.v"
[ -f "$reports/5_route_drc.rpt" ] || fail "no router violation report"

# worst slack and path by corner
declare -A slack
if [ -s "$reports/6_finish_corners.rpt" ]; then
  for corner in $corners; do
    for delay in max min; do
      body=$(section "$corner $delay")
      worst=$(awk '/slack \((MET|VIOLATED)\)$/ { v = $1 + 0; if (!n || v < m) m = v; n++ }
        END { if (n) print m }' <<<"$body")
      slack[$corner.$delay]=$worst
      if [ -z "$worst" ]; then
        fail "no $delay path at $corner"
        continue
      fi
      if awk -v s="$worst" 'BEGIN { exit !(s < 0) }'; then
        check=setup
        [ $delay = min ] && check=hold
        fail "negative $check slack $worst ps at $corner"
        while IFS= read -r line; do
          paths+=("  $corner $check $line")
        done < <(awk '/^Startpoint:/ { s = $2 } /^Endpoint:/ { e = $2 }
          /slack \(VIOLATED\)$/ { print $1, "ps from", s, "to", e }' <<<"$body")
      fi
    done
  done
  routed=$(section nets | awk '$1 == "routed" { print $2 }')
  open=$(section nets | awk '$1 == "open" { print $2 }')
else
  fail "no per-corner report $reports/6_finish_corners.rpt"
fi

# worst path between two units of the whole top, ports left out; a path that
# misses is already counted in the slacks above, so these only name the units
declare -A between
if [ "$top" = hvf_top ] && [ -s "$reports/6_finish_corners.rpt" ]; then
  for corner in $corners; do
    for delay in max min; do
      check=setup
      [ $delay = min ] && check=hold
      body=$(section "$corner $delay between units")
      if grep -q '^error' <<<"$body"; then
        fail "no $check path between units at $corner: $(grep -m 1 '^error' <<<"$body")"
        continue
      fi
      body=$(awk 'NF == 5 && $1 != "port" && $2 != "port" && $3 ~ /^-?[0-9.]+$/' <<<"$body")
      worst=$(awk 'NF == 5 { v = $3 + 0; if (!n || v < m) m = v; n++ } END { if (n) print m }' <<<"$body")
      if [ -z "$worst" ]; then
        fail "no $check path between units at $corner"
        continue
      fi
      between[$corner.$delay]=$worst
      while IFS= read -r line; do
        paths+=("  $corner $check between units $line")
      done < <(awk 'NF == 5 && $3 + 0 < 0 { print $1, "to", $2 ":", $3, "ps from", $4, "to", $5 }' <<<"$body")
    done
  done
fi

for value in cells macros area drc routed open; do
  [ -n "${!value:-}" ] || fail "no $value figure"
done
[ -n "${drc:-}" ] && [ "$drc" != 0 ] && fail "$drc router violations"
[ -n "${open:-}" ] && [ "$open" != 0 ] && fail "$open nets not routed"

line="$top cells ${cells:--} macros ${macros:--} area_um2 ${area:--}"
line+=" setup_wc_ps ${slack[WC.max]:--} setup_bc_ps ${slack[BC.max]:--}"
line+=" hold_wc_ps ${slack[WC.min]:--} hold_bc_ps ${slack[BC.min]:--}"
line+=" drc ${drc:--} open_nets ${open:--} minutes ${minutes:--}"
if [ "$top" = hvf_top ]; then
  line+=" between_setup_wc_ps ${between[WC.max]:--} between_setup_bc_ps ${between[BC.max]:--}"
  line+=" between_hold_wc_ps ${between[WC.min]:--} between_hold_bc_ps ${between[BC.min]:--}"
fi
verdict=PASS
[ ${#errors[@]} -gt 0 ] && verdict=FAIL
echo "$line $verdict" >"$dir/figures.txt"

# running summary: this unit's lines replace its earlier ones
mkdir -p "$(dirname "$summary")"
touch "$summary"
{
  awk -v top="$top" '$1 == top { skip = 1; next } /^  / && skip { next } { skip = 0; print }' "$summary"
  cat "$dir/figures.txt"
  for error in "${errors[@]}"; do
    echo "  $error"
  done
  for path in "${paths[@]}"; do
    echo "$path"
  done
} >"$summary.new"
mv "$summary.new" "$summary"

for name in cells area drc minutes memory_gb; do
  [ -n "${!name:-}" ] && echo "FIGURE pnr_$name ${!name}"
done
for key in WC.max BC.max WC.min BC.min; do
  [ -n "${slack[$key]:-}" ] && echo "FIGURE pnr_slack_${key/./_}_ps ${slack[$key]}"
  [ -n "${between[$key]:-}" ] && echo "FIGURE pnr_between_slack_${key/./_}_ps ${between[$key]}"
done

if [ ${#errors[@]} -gt 0 ]; then
  for error in "${errors[@]}"; do
    echo "ERROR: $error"
  done
  printf '%s\n' "${paths[@]}" | head -n 12
  exit 1
fi
