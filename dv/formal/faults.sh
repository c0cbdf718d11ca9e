#!/usr/bin/env bash
# usage: faults.sh LIST SBY OUT
# Each fault goes into its own copy of the sources; a fault passes when its proof fails.
set -u

list=$1
sby=$2
out=$3
failed=0

mkdir -p "$out"
while IFS=$'\t' read -r proof property file text replacement; do
  case $proof in '' | '#'*) continue ;; esac
  dir=$out/$proof-$property
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir"/
  if ! grep -Fq -- "$text" "$dir/$file"; then
    echo "FAIL  $proof $property: text not found in $file"
    failed=1
    continue
  fi
  python3 -c 'import sys; p,a,b=sys.argv[1:]; s=open(p).read(); open(p,"w").write(s.replace(a,b,1))' \
    "$dir/$file" "$text" "$replacement"
  (cd "$dir" && $sby -f -d run "dv/formal/$proof.sby" >log 2>&1)
  if grep -q "failed assertion .*$property" "$dir/log"; then
    echo "PASS  $proof $property: $(grep -o "failed assertion .*$property.*" "$dir/log" | head -n 1 | sed 's/.* step /step /')"
  else
    echo "FAIL  $proof $property: proof did not fail on $property"
    failed=1
  fi
  rm -rf "$dir/rtl" "$dir/dv" "$dir/run/model" "$dir/run/src"
done <"$list"
exit $failed
