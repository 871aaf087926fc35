#!/usr/bin/env bash
# Sample path proofs and their simulation run
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
here="$root/dv/formal"
out="${JBF_FORMAL_BUILD:-$root/build/formal}"
export TMPDIR=/tmp
mkdir -p "$out"

# Each proof as sby file and task, in the order of the path
proofs=(
  "fifo"
  "front prove"
  "front cover"
  "ring bmc"
  "ring late_bmc"
  "ring late_cover"
)

failed=0
results=()

# Run one proof and keep its verdict
run_proof() {
  local file=$1 task=${2:-}
  local dir="$out/${file}${task:+_$task}"
  local start=$SECONDS
  echo "== formal ${file}${task:+ $task}: running"
  # shellcheck disable=SC2086
  (cd "$here" && sby -f -d "$dir" "$file.sby" $task > "$dir.log" 2>&1)
  local status="ERROR"
  [[ -f "$dir/status" ]] && status=$(cut -d' ' -f1 "$dir/status")
  local line="${file}${task:+ $task}: ${status} in $((SECONDS - start)) s"
  if [[ "$status" != "PASS" ]]; then
    failed=1
    local cause
    cause=$(grep -m1 -E "failed assertion|Unreached cover|ERROR" "$dir.log" | sed 's/.*summary: *//')
    [[ -n "$cause" ]] && line="$line (${cause})"
  fi
  echo "== formal $line"
  results+=("$line")
}

# The CI set leaves out the unbounded front proof and the late ring runs,
# which take about 30 minutes together; make formal runs them all
ci_proofs=("fifo" "front cover" "ring bmc")

# Run only the proofs of one file if one is named, for example "ring"
for proof in "${proofs[@]}"; do
  if [[ "${1:-}" == "ci" ]]; then
    printf '%s\n' "${ci_proofs[@]}" | grep -qx "$proof" || continue
  elif [[ -n "${1:-}" && "${proof%% *}" != "$1" ]]; then
    continue
  fi
  # shellcheck disable=SC2086
  run_proof $proof
done

# Build the simulation of the same properties
sim="$out/sim"
mkdir -p "$sim"
echo "== formal simulation: building"
mapfile -t sources < <(sed -e 's://.*$::' "$root/rtl/jbf_formal.f" | grep -v -e '^\s*$' -e 'jbf_top.sv')
if ! (cd "$root" && verilator --cc --exe --build --assert -Wno-fatal --x-assign unique \
  --x-initial unique -O2 -j 2 --Mdir "$sim" --top-module tb_path "${sources[@]}" \
  dv/formal/tb_path.sv dv/formal/jbf_path_checker.sv dv/formal/tb_path.cpp) > "$sim/build.log" 2>&1; then
  tail -20 "$sim/build.log"
  results+=("simulation: build failed")
  failed=1
else
  seed=1
  while read -r name args; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    seed=$((seed + 1))
    # shellcheck disable=SC2086
    if timeout 60 "$sim/Vtb_path" +verilator+rand+reset+2 "+verilator+seed+$seed" $args \
      > "$sim/$name.log" 2>&1 && [[ "$(tail -1 "$sim/$name.log")" == "PASS $name" ]]; then
      line="simulation $name: PASS"
    else
      line="simulation $name: FAIL ($(grep -m1 -E '^FAIL|Assertion failed' "$sim/$name.log" | cut -c1-120))"
      failed=1
    fi
    echo "== formal $line"
    results+=("$line")
  done < "$here/tests.txt"
fi

echo "== formal summary"
printf '   %s\n' "${results[@]}"
exit $failed
