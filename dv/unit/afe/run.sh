#!/usr/bin/env bash
# Build and run the receive front unit tests outside the project runner.
#   dv/unit/afe/run.sh            full build, every line of tests.txt
#   dv/unit/afe/run.sh --formal   two lanes and two channels, the scenarios that apply
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
cd "$root"

rtl=(rtl/jbf_pkg.sv rtl/jbf_sync.sv rtl/jbf_rst_sync.sv rtl/jbf_afifo.sv
  rtl/jbf_afifo_checker.sv rtl/jbf_afe_lane.sv rtl/jbf_afe.sv rtl/jbf_afe_checker.sv)
tb=(dv/unit/afe/tb_afe.sv dv/unit/afe/tb_afe.cpp dv/unit/afe/afe_model.cpp)

build="full"
params=()
cflags=()
if [[ "${1:-}" == "--formal" ]]; then
  build="formal"
  params=(-GLanes=2 -GChannels=2)
  cflags=(-CFLAGS "-DAFE_LANES=2 -DAFE_CHANNELS=2")
fi

out="build/afe/$build"
mkdir -p "$out"
echo "== building $build into $out"
verilator --cc --exe --build --assert -Wno-fatal --x-assign unique --x-initial unique -O2 -j 2 \
  --Mdir "$out" --top-module tb_afe "${params[@]}" "${cflags[@]}" "${rtl[@]}" "${tb[@]}" \
  > "$out/build.log" 2>&1 || { tail -20 "$out/build.log"; exit 1; }

if [[ "$build" == "formal" ]]; then
  lines=()
  for test in acquire edges skew_max_low skew_max_high skew_reacquire reacquire core_reset \
    first_frame all_lost dead_map random; do
    lines+=("afe_${test}_1 +seed=1 +test=${test}")
  done
else
  mapfile -t lines < dv/unit/afe/tests.txt
fi

passed=0
failed=0
seed=1
for line in "${lines[@]}"; do
  read -r name args <<< "$line"
  seed=$((seed + 1))
  # shellcheck disable=SC2086
  if "$out/Vtb_afe" +verilator+rand+reset+2 "+verilator+seed+$seed" $args > "$out/$name.log" 2>&1 \
    && [[ "$(tail -1 "$out/$name.log")" == "PASS $name" ]]; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    echo "FAIL $name (log $out/$name.log)"
    tail -3 "$out/$name.log" | sed 's/^/    /'
  fi
done
echo "== $build: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
