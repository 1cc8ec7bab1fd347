#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
top=$(cd "$here/../.." && pwd)
root=$1
shift
only=" $* "
status=0
row=0

while IFS=$'\t' read -r proof file old new; do
  row=$((row + 1))
  if [ "$only" != "  " ] && [[ "$only" != *" $row "* ]]; then
    continue
  fi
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
    printf '%-3s %-18s %-26s %s\n' "$row" "$proof" "$file" "NOT APPLIED"
    status=1
    continue
  fi

  line=$("$copy/dv/formal/prove.sh" "$copy/dv/formal/${proof%%.*}.sby" "${proof#*.}" "$copy/work")
  result=$(awk '{print $2}' <<<"$line")
  step=$(grep -ho 'failed assertion .* step [0-9]*' "$copy/work"/*/logfile.txt 2>/dev/null |
    head -1 | grep -o '[0-9]*$')

  # A counterexample is the expected answer. An induction proof whose base
  # case is too short for the fault ends undecided, which also fails it.
  case "$result" in
    FAIL) verdict="counterexample at step $step" ;;
    UNKNOWN) verdict="undecided, no longer proved" ;;
    *) verdict="MISSED ($result)"; status=1 ;;
  esac
  printf '%-3s %-18s %-26s %s\n' "$row" "$proof" "$file" "$verdict"
done < "$here/planted.tsv"

exit $status
