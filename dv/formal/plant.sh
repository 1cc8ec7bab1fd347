#!/usr/bin/env bash
# Applies each fault of planted.tsv to its own copy of the sources and checks
# that the named proof fails on it.
# Usage: plant.sh <work root>
set -u

here=$(cd "$(dirname "$0")" && pwd)
top=$(cd "$here/../.." && pwd)
root=$1
status=0
row=0

while IFS=$'\t' read -r proof file old new; do
  row=$((row + 1))
  copy="$root/$row"
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r "$top/rtl" "$copy/rtl"
  cp -r "$here" "$copy/dv/formal"

  # The old text must occur exactly once, or the row is stale.
  if ! python3 - "$copy/$file" "$old" "$new" <<'PY'; then
import sys
path, old, new = sys.argv[1:4]
unescape = lambda s: s.replace("\\n", "\n").replace("\\t", "\t").replace("\\\\", "\\")
old, new = unescape(old), unescape(new)
text = open(path).read()
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
    printf '%-3s %-18s %-14s %s\n' "$row" "$proof" "NOT APPLIED" "$file"
    status=1
    continue
  fi

  line=$("$copy/dv/formal/prove.sh" "$copy/dv/formal/${proof%%.*}.sby" "${proof#*.}" "$copy/work")
  result=$(awk '{print $2}' <<<"$line")
  if [ "$result" = FAIL ]; then
    verdict=caught
  else
    verdict="MISSED ($result)"
    status=1
  fi
  printf '%-3s %-18s %-14s %s\n' "$row" "$proof" "$verdict" "$file"
done < "$here/planted.tsv"

exit $status
