#!/usr/bin/env bash
# Verilates and compiles every module of a split netlist as a library of its
# own, children first, each against the wrappers of the modules it holds.
#   build_blocks.sh <module folder> <object folder> <top> <model files...>
# VERILATOR, GATE_VERILATOR_FLAGS, GATE_CXX_OPT and GATE_BUILD_JOBS come from
# the Makefile.
set -euo pipefail

modules=$1
obj=$2
top=$3
shift 3
models=("$@")

children() {
  grep -oE '^ +snr_[A-Za-z0-9_]+ ' "$modules/$1.v" | tr -d ' ' | sort -u || true
}

# ORDER
# tsort takes one "child parent" pair a line, and each module names itself
# so that a module without children is listed too.
order=$(for file in "$modules"/*.v; do
  module=$(basename "$file" .v)
  echo "$module $module"
  children "$module" | sed "s/\$/ $module/"
done | tsort)

for module in $order; do
  [ "$module" = "$top" ] && continue
  wrappers=()
  for child in $(children "$module"); do
    wrappers+=("$obj/$child/$child.sv")
  done
  echo "block $module"
  # shellcheck disable=SC2086
  $VERILATOR $GATE_VERILATOR_FLAGS --lib-create "$module" --top-module "$module" -Mdir "$obj/$module" \
    "$modules/$module.v" "${wrappers[@]}" "${models[@]}" > "$obj/$module.log" 2>&1 ||
    { tail -n 20 "$obj/$module.log"; exit 1; }
  # shellcheck disable=SC2086
  make -s -C "$obj/$module" -f "V$module.mk" -j "$GATE_BUILD_JOBS" $GATE_CXX_OPT >> "$obj/$module.log" 2>&1 ||
    { tail -n 20 "$obj/$module.log"; exit 1; }
done

# The top is built by the Makefile with the harness, from this list.
for child in $(children "$top"); do
  echo "$obj/$child/$child.sv"
done > "$obj/top_wrappers.f"
