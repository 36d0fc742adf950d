#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the Murphi models
# =============================================================================

set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${BUILD_DIR:-build/model}
time_limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)

for tool in rumur cc timeout stdbuf; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done

failures=0

# -----------------------------------------------------------------------------
# One run: name, model, expected outcome, expected error text, constant edits
# -----------------------------------------------------------------------------

run_model() {
  local name=$1 source=$2 expect=$3 pattern=$4
  shift 4
  local model=$build_dir/$name.m
  local log=$build_dir/$name.log

  cp "$model_dir/$source" "$model"
  local edit
  for edit in "$@"; do
    local constant=${edit%%=*} value=${edit#*=}
    if ! grep -Eq "^ *$constant *:" "$model"; then
      echo "FAIL: $name: constant $constant not found in $source"
      failures=$((failures + 1))
      return
    fi
    sed -Ei "s/^( *$constant *: *)[^;]*;/\1$value;/" "$model"
  done

  if ! rumur --deadlock-detection stuck --output "$build_dir/$name.c" "$model" \
       > "$build_dir/$name.gen.log" 2>&1; then
    echo "FAIL: $name: model does not translate (see $build_dir/$name.gen.log)"
    failures=$((failures + 1))
    return
  fi
  if ! cc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread \
       > "$build_dir/$name.cc.log" 2>&1; then
    echo "FAIL: $name: verifier does not compile (see $build_dir/$name.cc.log)"
    failures=$((failures + 1))
    return
  fi

  local start=$SECONDS status
  timeout "$time_limit" stdbuf -oL "$build_dir/$name" > "$log" 2>&1
  status=$?
  local elapsed=$((SECONDS - start))
  local states
  states=$(grep -aEo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)

  if [ "$status" -eq 124 ]; then
    echo "FAIL: $name: no result within $time_limit s"
    failures=$((failures + 1))
    return
  fi

  case $expect in
    pass)
      if [ "$status" -eq 0 ] && grep -aq 'No error found' "$log"; then
        echo "PASS: $name: ${states:-no state count} in $elapsed s"
      else
        echo "FAIL: $name: exit $status (see $log)"
        failures=$((failures + 1))
      fi
      ;;
    fail)
      if [ "$status" -ne 0 ] && grep -aEq "$pattern" "$log"; then
        echo "PASS: $name: counterexample found ($(grep -aEo "$pattern" "$log" | head -1)) in $elapsed s"
      elif [ "$status" -eq 0 ]; then
        echo "FAIL: $name: variant produced no counterexample"
        failures=$((failures + 1))
      else
        echo "FAIL: $name: exit $status without the expected error (see $log)"
        failures=$((failures + 1))
      fi
      ;;
  esac
}

# -----------------------------------------------------------------------------
# Protocol
# -----------------------------------------------------------------------------

# The full model (three L1s, two lines, every agent) runs past the time
# limit, so it is checked in two cut-down configurations.
run_model protocol_one_line iv_protocol.m pass '' \
  NUM_LINES=1
run_model protocol_two_lines iv_protocol.m pass '' \
  NUM_L1=2 WITH_HOST=false WITH_HASH=false
run_model protocol_count_at_queue iv_protocol.m fail \
  'invariant "[a-z ]+" failed' NUM_LINES=1 COUNT_AT_QUEUE=true

# -----------------------------------------------------------------------------
# Bank pipeline
# -----------------------------------------------------------------------------

run_model pipeline iv_pipeline.m pass ''
run_model pipeline_way_wait_on_lock iv_pipeline.m fail \
  'liveness property "every request completes" violated' WAY_WAIT_ON_LOCK=true
run_model pipeline_refetch_during_write_back iv_pipeline.m fail \
  'fill returns stale data' NUM_REQUESTERS=2 HOLD_REFETCH=false

if [ "$failures" -ne 0 ]; then
  echo "$failures model check(s) failed"
  exit 1
fi
echo "all model checks passed"
