#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# run_test.sh : build, run and judge one test on one simulator
# ----------------------------------------------------------------------------
#
# Usage: run_test.sh RUN_DIR TIMEOUT_S PRE_DONE FAIL_PATTERN BUILD_CMD RUN_CMD
#        [POST_CMD]
# Writes RUN_DIR/result as "PASS" or "FAIL <reason>" and always exits 0, so
# that a parallel make goes on with the other runs. In the commands, @RUN@
# stands for RUN_DIR and @TEST@ for the test folder above it.

set -uo pipefail

run_dir=$1
timeout_s=$2
pre_done=$3
fail_pattern=$4
build_cmd=$5
run_cmd=$6
post_cmd=${7:-}
test_dir=$(dirname "$run_dir")
build_cmd=${build_cmd//@RUN@/$run_dir}
build_cmd=${build_cmd//@TEST@/$test_dir}
run_cmd=${run_cmd//@RUN@/$run_dir}
run_cmd=${run_cmd//@TEST@/$test_dir}
post_cmd=${post_cmd//@RUN@/$run_dir}
post_cmd=${post_cmd//@TEST@/$test_dir}

rm -rf "$run_dir"
mkdir -p "$run_dir"
result=$run_dir/result
start=$(date +%s)

# A run's own compiled model is removed once judged, and a passing run keeps
# only its result, commands, logs and coverage, because a full set of models
# and memory images does not fit the disk of a CI machine. KEEP_OBJ=1 keeps
# the model and every file of a passing run.
finish() {
  echo "$1" > "$result"
  if [[ -z ${KEEP_OBJ:-} ]]; then
    rm -rf "$run_dir/obj"
    if [[ $1 == PASS ]]; then
      find "$run_dir" -type f -size +1M ! -name '*.log' ! -name coverage.dat -delete
    fi
  fi
  exit 0
}

# No file that a run writes may pass LOG_LIMIT_MB (256 MB by default): a
# design fault that prints a message every clock would otherwise fill the
# disk. The simulator is then stopped by the file size signal, and the run
# fails on the messages already written or on its exit code.
log_limit_kb=$(( ${LOG_LIMIT_MB:-256} * 1024 ))

remaining() {
  local left=$((timeout_s - ($(date +%s) - start)))
  ((left < 1)) && left=1
  echo "$left"
}

if [[ ! -f $pre_done ]]; then
  finish "FAIL pre-step failed"
fi

# Build
printf '%s\n%s\n%s\n' "$build_cmd" "$run_cmd" "$post_cmd" > "$run_dir/commands"
timeout --kill-after=10 "$(remaining)" bash -c "$build_cmd" > "$run_dir/build.log" 2>&1
status=$?
if [[ $status -eq 124 || $status -eq 137 ]]; then
  finish "FAIL timeout after ${timeout_s} s in build"
elif [[ $status -ne 0 ]]; then
  finish "FAIL does not build (exit $status, see build.log)"
fi

# Run
timeout --kill-after=10 "$(remaining)" bash -c "ulimit -f $log_limit_kb; $run_cmd" > "$run_dir/sim.log" 2>&1
status=$?
log=$run_dir/sim.log

# Judge
if [[ $status -eq 124 || $status -eq 137 ]]; then
  finish "FAIL timeout after ${timeout_s} s"
elif grep -qi 'watchdog' "$log"; then
  finish "FAIL watchdog"
elif grep -qE "$fail_pattern" "$log"; then
  finish "FAIL $(grep -m1 -E "$fail_pattern" "$log" | cut -c1-120)"
elif [[ $status -ne 0 ]]; then
  finish "FAIL exit code $status"
elif ! grep -q '^TEST PASSED' "$log"; then
  finish "FAIL no TEST PASSED line"
fi

# Check against the reference model
if [[ -n $post_cmd ]]; then
  timeout --kill-after=10 "$(remaining)" bash -c "$post_cmd" > "$run_dir/post.log" 2>&1
  status=$?
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    finish "FAIL timeout after ${timeout_s} s in the post-check"
  elif [[ $status -ne 0 ]]; then
    finish "FAIL post-check (exit $status, see post.log)"
  fi
fi
finish "PASS"
