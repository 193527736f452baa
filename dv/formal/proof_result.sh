#!/bin/sh
# proof_result.sh WORKDIR NAME SECONDS prints the result line of one finished proof.
dir=$1
name=$2
seconds=$3

config=$dir/config.sby
if [ -f "$dir/status" ]; then
  result=$(awk 'NR == 1 { print $1 }' "$dir/status")
else
  result=NORESULT
fi

mode=$(awk '$1 == "mode" { print $2 }' "$config" 2>/dev/null)
depth=$(awk '$1 == "depth" { print $2 }' "$config" 2>/dev/null)
engine=$(awk '/^\[engines\]/ { getline; print $1, $2; exit }' "$config" 2>/dev/null)

case "$mode $engine" in
  "prove abc pdr") kind="prove, PDR, unbounded" ;;
  "prove smtbmc"*) kind="prove, k-induction, depth ${depth:-20}" ;;
  "bmc "*) kind="bounded, depth ${depth:-20}" ;;
  "cover "*) kind="cover, depth ${depth:-20}" ;;
  *) kind="unknown mode" ;;
esac

if [ "$result" = PASS ]; then
  printf 'PASS %-24s %-32s %ss\n' "$name" "$kind" "$seconds"
else
  printf 'FAIL %-24s %-32s %ss, %s, see %s/logfile.txt\n' "$name" "$kind" "$seconds" "$result" "$dir"
fi
