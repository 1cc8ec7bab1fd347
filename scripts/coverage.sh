#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-build/coverage}")
jobs=${2:-2}
mkdir -p "$out"
cd "$root"

sim_flags=${VERILATOR_SIM_FLAGS:---assert -Wall --x-assign unique --x-initial unique -O2 --build-jobs 2}
build_jobs=${COVERAGE_BUILD_JOBS:-4}
cover_sv=rtl/check/snr_cover.sv

cov_flags="--coverage-line --coverage-user --build-jobs $build_jobs -MAKEFLAGS OBJCACHE=$root/dv/coverage/compile.sh"
cov_flags+=" $root/dv/coverage/snr_coverage_dump.sv $root/dv/coverage/snr_coverage_dump.cpp"

# The cover module binds into the block top, so only the top-level bench
# reads it. Until the checker list names it, that bench gets a list of its
# own that does, because the module must follow the packages.
top_args=
if ! grep -q 'snr_cover\.sv' rtl/snr_npu_check.f; then
  printf -- '-F %s\n%s\n' "$root/rtl/snr_npu_check.f" "$root/$cover_sv" >"$out/snr_npu_check_cover.f"
  top_args="CHECKLIST=$out/snr_npu_check_cover.f"
fi

# BENCHES
# name, folder, module that carries the writer, extra make arguments
benches=(
  "tb dv/tb snr_npu_top BUILD=small"
  "tb_large dv/tb snr_npu_top BUILD=large MACROS=1"
  "cp dv/unit/cp snr_cp"
  "dma dv/unit/dma snr_dma"
  "gemm dv/unit/gemm snr_gemm BUILD=small"
  "vec dv/unit/vec snr_vec BUILD=small"
  "opt dv/unit/opt snr_opt"
  "spad dv/unit/spad snr_spad"
)

# A bench is built again from scratch when its flags or the coverage sources
# change, because the bench Makefiles track neither.
stamp_of() {
  {
    echo "$sim_flags $cov_flags $*"
    cat dv/coverage/snr_coverage_dump.* dv/coverage/compile.sh
    if [ "$2" = snr_npu_top ]; then cat "$cover_sv"; fi
  } | sha1sum | cut -c1-40
}

run_bench() {
  local name=$1 dir=$2 module=$3
  shift 3
  local bench_out=$out/$name stamp
  if [ "$module" = snr_npu_top ] && [ -n "$top_args" ]; then
    set -- "$@" "$top_args"
  fi
  stamp=$(stamp_of "$name" "$module" "$@")
  if [ "$(cat "$bench_out/stamp" 2>/dev/null)" != "$stamp" ]; then
    rm -rf "$bench_out"
  fi
  rm -rf "$bench_out/dat" "$out/$name.result"
  mkdir -p "$bench_out/dat"
  echo "$stamp" >"$bench_out/stamp"

  local start=$SECONDS status=0 files
  SNR_COVERAGE_DIR=$bench_out/dat make --no-print-directory -C "$dir" run BUILD_DIR="$bench_out" "$@" \
    VERILATOR_SIM_FLAGS="$sim_flags $cov_flags +define+SNR_COVERAGE_BIND=$module" \
    >"$out/$name.log" 2>&1 || status=$?
  files=$(find "$bench_out/dat" -name '*.dat' | wc -l)
  echo "$name $status $files $((SECONDS - start))" >"$out/$name.result"
}
export -f run_bench stamp_of
export out root sim_flags cov_flags top_args cover_sv

rm -f "$out"/*.result
start=$SECONDS
printf '%s\n' "${benches[@]}" | xargs -P "$jobs" -I{} bash -c 'run_bench {}'
echo "coverage: benches built and ran in $((SECONDS - start)) s"

# MERGE
mapfile -t dats < <(find "$out" -path '*/dat/*.dat' | sort)
rm -rf "$out/merged.dat" "$out/merged.info" "$out/annotated"
if [ ${#dats[@]} -gt 0 ]; then
  verilator_coverage --write "$out/merged.dat" "${dats[@]}" &&
    verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" &&
    verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null
fi

# CHECKS
# A report that stops early, for a missing file or a line it cannot read,
# still ends with the count line and fails.
python3 "$root/dv/coverage/report.py" "$root" "$out" "${benches[@]}" 2>&1 | tee "$out/report.txt"
status=${PIPESTATUS[0]}
if ! tail -n 1 "$out/report.txt" | grep -qE '^[0-9]+ passed, [0-9]+ failed$'; then
  echo "FAIL the coverage report stopped early (exit status $status)"
  echo "0 passed, 1 failed"
  exit 1
fi
exit "$status"
