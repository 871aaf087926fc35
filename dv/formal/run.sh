#!/usr/bin/env bash
# Sample path proofs and their simulation run
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
here="$root/dv/formal"
out="${JBF_FORMAL_BUILD:-$root/build/formal}"
jobs="${JBF_FORMAL_JOBS:-2}"
limit="${JBF_FORMAL_TIMEOUT:-1800}"
export TMPDIR=/tmp
mkdir -p "$out"

# Each proof as sby file and task, longest first so that two at a time end
# together. CI runs them all.
proofs=(
  "front frames"
  "front sched"
  "ring deep_cover"
  "ring late_cover"
  "ring deep"
  "ring deep_late"
  # Cover mode at depth 105, both lap covers reached at step 104
  "ring lap_cover"
  "fifo depth16"
  "ring full"
  "ring late"
  "ring short"
  "front cover"
  "front index"
  "ring write"
  "fifo depth8"
  "fifo depth4"
  "fifo overflow8"
  "fifo overflow16"
  "front overflow"
)

# Check that every tool is there before anything runs
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 boolector bitwuzla verilator timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "== formal error: $tool is missing"
    exit 1
  fi
done

# Run one proof and write its verdict line to its own file
run_proof() {
  local file=$1 task=$2
  local dir="$out/${file}_${task}"
  local start=$SECONDS
  echo "== formal $file $task: running"
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$file.sby" "$task" > "$dir.log" 2>&1)
  local code=$?
  local status="ERROR"
  [[ -f "$dir/status" ]] && status=$(cut -d' ' -f1 "$dir/status")
  [[ $code -eq 124 ]] && status="TIMEOUT"
  [[ $code -ne 0 && "$status" == "PASS" ]] && status="ERROR"
  local line="$file $task: $status in $((SECONDS - start)) s"
  if [[ "$status" != "PASS" ]]; then
    local cause
    cause=$(grep -m1 -E "failed assertion|Unreached cover|ERROR" "$dir.log" | sed 's/.*summary: *//')
    [[ -n "$cause" ]] && line="$line (${cause})"
  fi
  echo "== formal $line"
  echo "$line" > "$dir.verdict"
}

# Pick the proofs: all of them (also for ci), or those of one file such as ring
selected=()
for proof in "${proofs[@]}"; do
  [[ -n "${1:-}" && "${1:-}" != "ci" && "${proof%% *}" != "$1" ]] && continue
  selected+=("$proof")
done

# Run them a few at a time
failed=0
results=()
running=0
for proof in "${selected[@]}"; do
  # shellcheck disable=SC2086
  set -- $proof
  rm -f "$out/${1}_${2}.verdict"
  run_proof "$1" "$2" &
  running=$((running + 1))
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Collect the verdicts in order
for proof in "${selected[@]}"; do
  # shellcheck disable=SC2086
  set -- $proof
  verdict="$out/${1}_${2}.verdict"
  if [[ -f "$verdict" ]]; then
    line=$(cat "$verdict")
  else
    line="$1 $2: no verdict"
  fi
  [[ "$line" == *": PASS in "* ]] || failed=1
  results+=("$line")
done

# Build the simulation of the same properties
sim="$out/sim"
mkdir -p "$sim"
echo "== formal simulation: building"
mapfile -t sources < <(sed -e 's://.*$::' "$root/rtl/jbf.f" | grep -v -e '^\s*$' -e 'jbf_top.sv')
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
