#!/usr/bin/env bash
# usage: eqcheck.sh TOP NETLIST STAGES DIR FILES BUDGET LIB...
# exit 0 only when eqcheck proves the netlist equal to the RTL
set -u

top=$1
netlist=$2
stages=$3
dir=$4
files=$5
budget=$6
shift 6
libs=("$@")

for input in "$netlist" "$files"; do
  if [ ! -s "$input" ]; then
    echo "ERROR: $input is missing or empty"
    exit 1
  fi
done
if [ ! -s "$stages/hints.lec" ]; then
  echo "ERROR: no stages in $stages (hints.lec missing)"
  exit 1
fi

# eqcheck refuses inputs in its working folder and paths through links, so
# real copies go one folder below
rm -rf "$dir/in" "$dir/report.json" "$dir/eqcheck.log"
mkdir -p "$dir/in"
cp -L "$netlist" "$dir/in/net.v" || exit 1
cp -RL "$stages" "$dir/in/stages" || exit 1

# reference
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_args[@]}" -o "$dir/in/ref.v" \
  --findings "$dir/in/ref.findings" -f "$files" || {
  echo "ERROR: reference of $top not written"
  exit 1
}
if grep -q '^stop' "$dir/in/ref.findings"; then
  echo "ERROR: reference refused:"
  grep '^stop' "$dir/in/ref.findings" | head -n 5
  exit 1
fi
echo "reference findings by kind:"
awk '{ print $1 }' "$dir/in/ref.findings" | sort | uniq -c

# job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=
  for lib in "${libs[@]}"; do
    printf "%s'%s'" "$separator" "$lib"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$dir/job.yaml"

(cd "$dir" && eqcheck --config job.yaml) >"$dir/eqcheck.out" 2>&1
code=$?
grep -m 1 'Verdict:' "$dir/eqcheck.out" | sed 's/^.*Verdict: /verdict: /'

case $code in
  0)
    echo "FIGURE equiv_proved 1"
    ;;
  1)
    echo "ERROR: $top netlist differs from the RTL (exit 1)"
    grep -m 8 'Found difference\|diagnosis:' "$dir/eqcheck.out" | sed 's/^.*\[eqcheck\] /    /'
    ;;
  2)
    echo "ERROR: no answer for $top within ${budget} s (exit 2)"
    tail -n 5 "$dir/eqcheck.out" | sed 's/^/    /'
    ;;
  *)
    echo "ERROR: eqcheck could not run on $top (exit $code)"
    tail -n 10 "$dir/eqcheck.out" | sed 's/^/    /'
    ;;
esac
exit $code
