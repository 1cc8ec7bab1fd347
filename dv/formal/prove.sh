#!/usr/bin/env bash
set -u

sby_file=$1
task=$2
root=$3
name=$(basename "$sby_file" .sby)
work="$root/${name}_${task}"

mkdir -p "$root"
( cd "$(dirname "$sby_file")" && sby -f -d "$work" "$(basename "$sby_file")" "$task" ) \
  > "$root/${name}_${task}.out" 2>&1

# Anything but PASS counts as a failure, including a missing status file.
result=ERROR
if [ -f "$work/status" ]; then
  result=$(cut -d' ' -f1 "$work/status")
fi

config="$work/config.sby"
mode=$(awk '$1 == "mode" {print $2}' "$config" 2>/dev/null)
depth=$(awk '$1 == "depth" {print $2}' "$config" 2>/dev/null)
engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1 " " $2; exit}' "$config" 2>/dev/null)
case "$mode" in
  prove)
    if [ "${engine%% *}" = abc ]; then
      bound="unbounded (abc pdr)"
    else
      bound="unbounded (k-induction, k=${depth:-20}, ${engine#* })"
    fi ;;
  bmc) bound="bounded, depth ${depth:-20} (${engine#* })" ;;
  cover) bound="covers within depth ${depth:-20}" ;;
  *) bound="no configuration" ;;
esac
seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$work/logfile.txt" 2>/dev/null | tail -1)

printf '%-22s %-8s %-44s %6ss\n' "$name.$task" "$result" "$bound" "${seconds:-?}"
[ "$result" = PASS ]
