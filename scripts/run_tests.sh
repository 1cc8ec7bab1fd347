#!/usr/bin/env bash
# Runs the model self-tests, the reference-layer and step checks, every
# testbench (dv/unit/*/ and dv/tb/) and prints the pass/fail count.
# A testbench that prints its own "N passed, N failed" line adds those
# counts, and any other counts as one test. A nonzero exit is always a fail.
set -uo pipefail

out_dir=$(realpath -m "${1:-build/test}")
jobs=${2:-2}
mkdir -p "$out_dir"

# The top-level benches take longest to build, so they start first and the
# short ones fill the other slots. The small build also runs three tests,
# and the large build its whole group, on the ASAP7 macro models.
benches=()
for makefile in dv/tb/Makefile dv/unit/vec/Makefile dv/unit/gemm/Makefile dv/unit/cp/Makefile \
  dv/model/Makefile dv/py/Makefile dv/step/Makefile dv/unit/*/Makefile; do
  dir=$(dirname "$makefile")
  if [ -f "$makefile" ] && [[ ! " ${benches[*]} " =~ " $dir " ]]; then
    benches+=("$dir")
  fi
done
if [ ${#benches[@]} -eq 0 ]; then
  echo "test: no testbench found under dv/unit or dv/tb"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ "${benches[0]}" = dv/tb ]; then
  benches=(dv/tb "dv/tb BUILD=large MACROS=1" "dv/tb MACROS=1" "${benches[@]:1}")
fi

run_one() {
  local dir=${1%% *} out_dir=$2
  local args=()
  read -ra args <<<"${1#"$dir"}"
  local name=${dir#dv/}
  name=${name//\//_}
  if [ ${#args[@]} -gt 0 ]; then
    name=${name}_$(printf '%s' "${args[*]}" | tr 'A-Z =' 'a-z__')
  fi
  local log=$out_dir/$name.log
  local start=$SECONDS status=0
  make --no-print-directory -C "$dir" run BUILD_DIR="$out_dir/$name" "${args[@]}" >"$log" 2>&1 || status=$?
  local counts passed=0 failed=0
  counts=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1 | grep -oE '[0-9]+ passed, [0-9]+ failed')
  if [ -n "$counts" ]; then
    passed=${counts%% passed*}
    failed=${counts#*, }
    failed=${failed%% failed}
  elif [ $status -eq 0 ]; then
    passed=1
  fi
  if [ $status -ne 0 ] && [ "$failed" -eq 0 ]; then
    failed=1
  fi
  if [ $status -eq 0 ]; then
    echo "PASS $1 $passed passed, $failed failed ($((SECONDS - start)) s)"
  else
    echo "FAIL $1 $passed passed, $failed failed ($((SECONDS - start)) s), log $log"
    tail -n 20 "$log" | sed 's/^/  | /'
  fi
}
export -f run_one

summary=$out_dir/summary.txt
printf '%s\n' "${benches[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out_dir" | tee "$summary"
passed=0
failed=0
while read -r p f; do
  passed=$((passed + p))
  failed=$((failed + f))
done < <(sed -nE 's/^(PASS|FAIL) .* ([0-9]+) passed, ([0-9]+) failed.*/\2 \3/p' "$summary")
echo "$passed passed, $failed failed"
! grep -q '^FAIL' "$summary"
