#!/usr/bin/env bash
# ============================================================================
# run_core.sh  Build the core testbench and run every core case
# ============================================================================
# Usage: run_core.sh [BUILD_DIR] [CASE...]
# Builds the full and the reduced (CPR_REDUCED) testbench with Verilator and
# runs each dv/tests/cases/core_* case on the build its tb.args names. Cases
# named in the KNOWN_FAIL environment variable run as known issues. The builds
# take the Verilator options in COV_FLAGS, coverage counters by default, and
# each passing case leaves its counts in COV_DAT_DIR.
set -uo pipefail

repo=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$repo/build/core}
shift || true
cd "$repo"

# The counters keep Verilator from splitting step_ok of cpr_ppa_fetch, which
# it then reports as circular logic. That warning alone is waived here,
# because -Wall stops the build on any warning.
cov_flags=${COV_FLAGS---coverage-line --coverage-user}
[[ -n $cov_flags ]] && cov_flags+=" -Wno-UNOPTFLAT"
dat_dir=${COV_DAT_DIR:-$build/coverage}

build_tb() {
  local name=$1
  shift
  # Unoptimized C++: the full-size build takes minutes instead of a quarter hour
  verilator --binary --timing --assert -Wall -j "${VL_JOBS:-8}" --Mdir "$build/obj_$name" -o tb \
    -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 $cov_flags \
    --top-module tb_core -f dv/unit/core/core.f "$@" >"$build/build_$name.log" 2>&1 || {
    echo "FAIL   build $name, $build/build_$name.log"
    tail -n 20 "$build/build_$name.log"
    exit 1
  }
}

# Both builds at once
mkdir -p "$build"
build_tb full &
builds=($!)
build_tb reduced +define+CPR_REDUCED &
builds+=($!)
build_status=0
for pid in "${builds[@]}"; do
  wait "$pid" || build_status=1
done
[[ $build_status -eq 0 ]] || exit 1

if [[ $# -gt 0 ]]; then
  cases=("$@")
else
  cases=()
  for dir in dv/tests/cases/core_*; do
    cases+=("$(basename "$dir")")
  done
fi

status=0
for name in "${cases[@]}"; do
  dir=dv/tests/cases/$name
  variant=$(awk '$1 == "build" { print $2 }' "$dir/tb.args")
  args=$(awk '$1 == "args" { $1 = ""; print }' "$dir/tb.args")
  if [[ -z $variant ]]; then
    echo "FAIL   $name: no build line in $dir/tb.args"
    status=1
    continue
  fi
  expect=pass
  if [[ " ${KNOWN_FAIL:-} " == *" $name "* ]]; then
    expect=xfail
  fi
  coverage=()
  if [[ -n $cov_flags ]]; then
    coverage=(--coverage "$dat_dir" "$build/obj_$variant")
  fi
  # shellcheck disable=SC2086
  dv/bin/run_test "${coverage[@]}" "$name" "$build/log/$name.log" "$expect" \
    "$build/obj_$variant/tb" "+case=$dir" $args || status=1
done
exit $status
