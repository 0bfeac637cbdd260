#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : parallel test runner with known failures
# =============================================================================

set -uo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/.." || exit 2

KNOWN_FAILURES=${KNOWN_FAILURES:-dv/known_failures.txt}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-900}
VERILATOR_MAKE_FLAGS=${VERILATOR_MAKE_FLAGS:-}
# With CLEAN_PASSED=1 a passing run's compiled image and, at the end, the
# Verilator models are deleted, so a full run fits a small disk. Logs stay.
CLEAN_PASSED=${CLEAN_PASSED:-0}
# With COVERAGE_DATA=1 every Verilator run writes its coverage data beside
# its log, for models built with coverage on.
COVERAGE_DATA=${COVERAGE_DATA:-0}
# Stimulus is kept in STIMULUS_CACHE (TEST_ROOT/stimulus.cache unless set),
# so a later generation with the same inputs copies it instead of running
# the model again. STIMULUS_CACHE=none turns the store off.
STIMULUS_CACHE=${STIMULUS_CACHE:-}
FAIL_PATTERN='FAIL|ERROR|Error|FATAL|Fatal|Assertion failed'
read -r -a RUN_KINDS <<<"${RUN_KINDS:-verilator sim}"

# =============================================================================
# Known failures
# =============================================================================

# Prints the reason when the run is listed, else nothing.
known_reason() {
  local test=$1 kind=$2
  [[ -f $KNOWN_FAILURES ]] || return 0
  awk -v test="$test" -v kind="$kind" '
    /^[[:space:]]*(#|$)/ { next }
    $1 == test && ($2 == kind || $2 == "both") {
      $1 = ""; $2 = ""; sub(/^[[:space:]]+/, ""); print; exit
    }' "$KNOWN_FAILURES"
}

check_known_failures() {
  [[ -f $KNOWN_FAILURES ]] || return 0
  awk '
    /^[[:space:]]*(#|$)/ { next }
    NF < 3 || ($2 != "sim" && $2 != "verilator" && $2 != "both") {
      printf "%s:%d: expected <test> <sim|verilator|both> <reason>\n", FILENAME, FNR
      bad = 1
    }
    END { exit bad }' "$KNOWN_FAILURES"
}

# =============================================================================
# One step under a time limit
# =============================================================================

# The subshell takes the shell's report of a crashed child off the console.
# It writes the CPU seconds of the step and its children to cpu_file.
run_step() {
  local log=$1 limit=$2 command=$3 cpu_file=${4:-/dev/null}
  (
    timeout --kill-after=10 "$limit" bash -c "$command" </dev/null >"$log" 2>&1
    status=$?
    # times must run in this shell, not in a pipe, to see the children.
    if [[ $cpu_file != /dev/null ]]; then
      times >"$cpu_file.times"
      awk 'function seconds(t) { split(t, part, "m"); return part[1] * 60 + part[2] }
           NR == 2 { printf "%d\n", seconds($1) + seconds($2) + 0.5 }' "$cpu_file.times" >"$cpu_file"
      rm -f "$cpu_file.times"
    fi
    exit $status
  ) 2>/dev/null
}

# Sets reason for a failed step from its exit status.
exit_reason() {
  local status=$1 limit=$2
  if ((status == 124)); then
    reason="timed out after ${limit} s"
  elif ((status == 137)); then
    reason="killed after the time-out of ${limit} s or for lack of memory"
  elif ((status > 128)); then
    reason="killed by signal $((status - 128))"
  else
    reason="exit status $status"
  fi
}

# Sets reason when a finished run did not pass, else clears it.
judge_log() {
  local log=$1 status=$2 passes failure
  reason=""
  if ((status != 0)); then
    exit_reason "$status" "$TIMEOUT"
    return
  fi
  passes=$(grep -cE "^PASS ${TEST}[[:space:]]*\$" "$log")
  failure=$(grep -m1 -E "$FAIL_PATTERN" "$log")
  if [[ -n $failure ]]; then
    reason="failure message: ${failure:0:100}"
  elif ((passes == 0)); then
    reason="no PASS line"
  elif ((passes > 1)); then
    reason="$passes PASS lines"
  fi
}

# =============================================================================
# Shared Verilator models
# =============================================================================

# Tests with the same build command share one model. A command that names
# the test folder gets a model of its own.
model_key() {
  local source=$VERILATOR_BUILD
  [[ $source == *'${TEST_DIR}'* ]] && source+=" $TEST"
  printf '%s' "$source" | md5sum | cut -c1-16
}

# The compile joins the job server of the preparation step, so a large model
# takes the cores that small ones leave.
build_model() {
  local key=$1 status start=$SECONDS
  local model_dir=$MODEL_ROOT/$key
  mkdir -p "$model_dir"
  run_step "$model_dir.log" "$BUILD_TIMEOUT" \
    "$(cat "$model_dir.cmd") -Mdir $model_dir && $(printf '%q' "$0") --runtime $(printf '%q' "$MODEL_ROOT") $key && make -C $model_dir -f $(cat "$model_dir.model").mk $VERILATOR_MAKE_FLAGS" \
    "$model_dir.cpu"
  status=$?
  echo "$status" >"$model_dir.status"
  echo "$((SECONDS - start))" >"$model_dir.time"
}

# Every model links the same Verilator run-time objects. The first model
# with a given set of settings compiles them and keeps a copy, and the later
# ones take that copy. The copies are written after the model's makefile,
# so make takes them as up to date.
share_runtime() {
  local key=$1 model_dir=$MODEL_ROOT/$1 model objects store
  model=$(cat "$model_dir.model")
  mapfile -t objects < <(awk '
    /^VM_GLOBAL_(FAST|SLOW) \+= / { list = 1; next }
    list && NF == 0 { list = 0 }
    list { name = $1; if (name != "\\") print name ".o"; if ($NF != "\\") list = 0 }' \
    "$model_dir/${model}_classes.mk")
  ((${#objects[@]} > 0)) || return 0
  store=$MODEL_ROOT/runtime/$({
    grep -E '^VM_[A-Z0-9_]+ = ' "$model_dir/${model}_classes.mk" | grep -v '^VM_PARALLEL_BUILDS '
    sed -e '/^#/d' -e '/^include /,$d' -e "s/$model/MODEL/g" "$model_dir/$model.mk"
    printf '%s\n' "${objects[@]}" "$VERILATOR_MAKE_FLAGS" "${CXX:-}" "${CXXFLAGS:-}"
  } | md5sum | cut -c1-16)
  mkdir -p "$MODEL_ROOT/runtime"
  (
    flock 9 || exit 1
    if [[ -f $store/complete ]]; then
      for object in "${objects[@]}"; do
        cp "$store/$object" "$model_dir/$object" || exit 1
      done
    else
      make -C "$model_dir" -f "$model.mk" $VERILATOR_MAKE_FLAGS "${objects[@]}" || exit 1
      rm -rf "$store" && mkdir -p "$store" || exit 1
      for object in "${objects[@]}"; do
        cp "$model_dir/$object" "$store/$object" || exit 1
      done
      touch "$store/complete"
    fi
  ) 9>"$store.lock"
}

# =============================================================================
# Stimulus generation
# =============================================================================

# Files that the runner itself writes into a test folder
RUNNER_FILES='\./\(gen\.\(log\|status\|time\|cpu\|cpu\.times\|start\)\|test\.def\|coverage\.dat\|\(sim\|verilator\)\.\(log\|result\|cpu\|cpu\.times\)\)'

# Key of a test's stimulus: its generation command with the test folder left
# as a reference, the Python and NumPy versions, and the files of the
# testbench folders and sw/, which hold the model, the generators and the
# register header. Sources that only the simulators read are left out.
STIMULUS_SKIP='.*\.\(sv\|svh\|v\|vlt\|f\|mk\|pyc\)'
stimulus_salt() {
  [[ -z ${STIMULUS_SALT:-} ]] || return 0
  STIMULUS_SALT=$({
    python3 -c 'import sys, numpy; print(sys.version, numpy.__version__)' 2>&1
    find dv -mindepth 2 -type f ! -path '*/__pycache__/*' ! -regex "$STIMULUS_SKIP" |
      cat - <(find sw -type f) | LC_ALL=C sort | xargs md5sum
  } | md5sum | cut -c1-16)
  export STIMULUS_SALT
}

stimulus_key() {
  printf '%s\n%s' "$STIMULUS_SALT" "$GEN" | md5sum | cut -c1-16
}

# Copies a kept stimulus into the test folder, with the log of the run that
# wrote it. Returns 1 when none is kept.
stimulus_reuse() {
  local entry=$1 target
  [[ -f $entry/files.list ]] || return 1
  target=$(cd "$TEST_DIR" && pwd) || return 1
  (cd "$entry/files" && cp -a . "$target/") || return 1
  {
    cat "$entry/gen.log"
    echo "stimulus: copied from $entry, written by $(cat "$entry/test")"
  } >"$TEST_DIR/gen.log"
  return 0
}

# Keeps the files that a passing generation wrote after the marker, a file of
# the test folder. A store that another generation filled first is left as
# it is.
stimulus_keep() {
  local entry=$1 marker=$2 staging
  mkdir -p "$(dirname "$entry")"
  staging=$(mktemp -d "$entry.XXXXXX") || return
  (
    cd "$TEST_DIR" &&
      find . -type f -newer "$marker" ! -path './sim.cache/*' ! -regex "$RUNNER_FILES" \
        >"$staging/files.list" &&
      mkdir "$staging/files" &&
      xargs -r -d '\n' cp -a --parents -t "$staging/files" <"$staging/files.list"
  ) || { rm -rf "$staging"; return; }
  cp "$TEST_DIR/gen.log" "$staging/gen.log"
  echo "$TEST" >"$staging/test"
  mv -T "$staging" "$entry" 2>/dev/null || rm -rf "$staging"
}

generate() {
  local test=$1 status start=$SECONDS entry="" marker
  source "$TEST_ROOT/$test/test.def"
  export TEST_DIR
  mkdir -p "$TEST_DIR"
  rm -f "$TEST_DIR"/gen.{status,time,cpu}
  if [[ -z $GEN ]]; then
    echo 0 >"$TEST_DIR/gen.status"
    echo 0 >"$TEST_DIR/gen.time"
    echo 0 >"$TEST_DIR/gen.cpu"
    return
  fi
  if [[ $STIMULUS_CACHE != none ]]; then
    stimulus_salt
    entry=$(realpath -m "${STIMULUS_CACHE:-$TEST_ROOT/stimulus.cache}")/$(stimulus_key)
  fi
  if [[ -n $entry ]] && stimulus_reuse "$entry"; then
    echo 0 >"$TEST_DIR/gen.status"
    echo 0 >"$TEST_DIR/gen.time"
    echo 0 >"$TEST_DIR/gen.cpu"
    return
  fi
  marker=gen.start
  touch "$TEST_DIR/$marker"
  run_step "$TEST_DIR/gen.log" "$TIMEOUT" "$GEN" "$TEST_DIR/gen.cpu"
  status=$?
  ((status != 0)) || [[ -z $entry ]] || stimulus_keep "$entry" "$marker"
  rm -f "$TEST_DIR/$marker"
  echo "$status" >"$TEST_DIR/gen.status"
  echo "$((SECONDS - start))" >"$TEST_DIR/gen.time"
}

# =============================================================================
# One run of a test in one simulator
# =============================================================================

run() {
  local test=$1 kind=$2 log status start outcome detail known model_dir
  source "$TEST_ROOT/$test/test.def"
  export TEST_DIR
  log=$TEST_DIR/$kind.log
  echo 0 >"$TEST_DIR/$kind.cpu"
  start=$SECONDS
  reason=""
  model_dir=$MODEL_ROOT/$(model_key)

  status=$(cat "$TEST_DIR/gen.status" 2>/dev/null || echo missing)
  if [[ $status != 0 ]]; then
    log=$TEST_DIR/gen.log
    reason="stimulus generation failed ($status)"
  elif [[ $kind == sim ]]; then
    run_step "$log" "$TIMEOUT" "$SIM_RUN" "$TEST_DIR/$kind.cpu"
    judge_log "$log" $?
  else
    status=$(cat "$model_dir.status" 2>/dev/null || echo missing)
    if [[ $status != 0 ]]; then
      log=$model_dir.log
      exit_reason "$status" "$BUILD_TIMEOUT"
      reason="build failed, $reason"
    else
      local coverage_arg=""
      rm -f "$TEST_DIR/coverage.dat"
      [[ $COVERAGE_DATA != 1 ]] || coverage_arg=" +verilator+coverage+file+$TEST_DIR/coverage.dat"
      run_step "$log" "$TIMEOUT" "$model_dir/$VERILATOR_MODEL $VERILATOR_ARGS$coverage_arg" \
        "$TEST_DIR/$kind.cpu"
      judge_log "$log" $?
    fi
  fi

  known=$(known_reason "$test" "$kind")
  if [[ -z $reason ]]; then
    outcome=$([[ -n $known ]] && echo XPASS || echo PASS)
    detail=""
  elif [[ -n $known ]]; then
    outcome=XFAIL
    detail=" ($known; $log: $reason)"
  else
    outcome=FAIL
    detail=" ($log) $reason"
  fi
  echo "$outcome $((SECONDS - start)) $(cat "$TEST_DIR/$kind.cpu")" >"$TEST_DIR/$kind.result"
  echo "$outcome $test [$kind]$detail"
  if [[ $CLEAN_PASSED == 1 && $outcome == PASS && $kind == sim ]]; then
    rm -rf "$TEST_DIR/sim.cache"
  fi
}

# =============================================================================
# Main
# =============================================================================

case ${1:-} in
  --generate)
    TEST_ROOT=$2 MODEL_ROOT=$3
    generate "$4"
    exit 0
    ;;
  --build)
    TEST_ROOT=$2 MODEL_ROOT=$3
    build_model "$4"
    exit 0
    ;;
  --runtime)
    MODEL_ROOT=$2
    share_runtime "$3"
    exit
    ;;
  --run)
    TEST_ROOT=$2 MODEL_ROOT=$3
    run "$4" "$5"
    exit 0
    ;;
esac

if (($# < 3)); then
  echo "usage: $0 TEST_ROOT JOBS TEST..." >&2
  exit 2
fi
TEST_ROOT=$1
JOBS=$2
shift 2
TESTS=("$@")
MODEL_ROOT=$TEST_ROOT/verilator.models

check_known_failures || exit 1
[[ $STIMULUS_CACHE == none ]] || stimulus_salt

# -----------------------------------------------------------------------------
# Test folders and model list
# -----------------------------------------------------------------------------

# A test runs in both simulators unless its definition names fewer, and
# RUN_KINDS can leave one simulator out. A test left with no run is skipped.
declare -A model_command=() model_name=() model_users=() test_runs=() test_model=()
declare -A test_timeout=() gen_first=() gen_after=()
run_count=0
selected=()
mkdir -p "$MODEL_ROOT"
for test in "${TESTS[@]}"; do
  definition=$TEST_ROOT/$test/test.def
  [[ -f $definition ]] || { echo "missing $definition" >&2; exit 1; }
  RUNS="verilator sim"
  source "$definition"
  kinds=""
  for kind in $RUNS; do
    [[ " ${RUN_KINDS[*]} " != *" $kind "* ]] || kinds+="${kinds:+ }$kind"
  done
  RUNS=$kinds
  [[ -n $RUNS ]] || { echo "skipped $test (no run in ${RUN_KINDS[*]})"; continue; }
  selected+=("$test")
  rm -f "$TEST_DIR"/{gen.log,gen.status,gen.time,gen.cpu,*.result,*.cpu}
  test_runs[$test]=$RUNS
  test_timeout[$test]=$TIMEOUT
  run_count=$((run_count + $(wc -w <<<"$RUNS")))
  if [[ " $RUNS " == *" verilator "* ]]; then
    key=$(model_key)
    test_model[$test]=$key
    model_command[$key]=$VERILATOR_BUILD
    model_name[$key]=$VERILATOR_MODEL
    model_users[$key]=$((${model_users[$key]:-0} + 1))
  fi
  # A second test with the same generation waits for the first and copies it.
  if [[ -n $GEN && $STIMULUS_CACHE != none ]]; then
    key=$(stimulus_key)
    if [[ -n ${gen_first[$key]:-} ]]; then
      gen_after[$test]=${gen_first[$key]}
    else
      gen_first[$key]=$test
    fi
  fi
done
TESTS=("${selected[@]}")
((${#TESTS[@]} > 0)) || { echo "no test to run" >&2; exit 1; }
for key in "${!model_command[@]}"; do
  printf '%s\n' "${model_command[$key]}" >"$MODEL_ROOT/$key.cmd"
  printf '%s\n' "${model_name[$key]}" >"$MODEL_ROOT/$key.model"
  rm -f "$MODEL_ROOT/$key".{status,time,cpu}
done

echo "test: ${#TESTS[@]} tests, $run_count runs, ${#model_command[@]} Verilator models, $JOBS jobs"

# With few jobs the order matters. Models go first, those with the most runs
# waiting on them ahead, then the generations with the longest time limit,
# which the whole-chain tests have.
mapfile -t model_order < <(for key in "${!model_command[@]}"; do
  echo "${model_users[$key]} $key"
done | sort -k1,1rn -k2,2 | cut -d' ' -f2)
mapfile -t gen_order < <(for index in "${!TESTS[@]}"; do
  echo "${test_timeout[${TESTS[$index]}]} $index ${TESTS[$index]}"
done | sort -k1,1rn -k2,2n | cut -d' ' -f3)

# -----------------------------------------------------------------------------
# Generation, model builds and runs under one job server
# -----------------------------------------------------------------------------

# A run waits only for its own stimulus and model. Make starts the goals in
# the order listed, so every build and generation is under way before the
# first run takes a job. Each step records its own failure and exits with
# status 0, and -k keeps the rest going if a step dies all the same; such a
# run has no result and fails in the summary.
schedule=$MODEL_ROOT/schedule.mk
{
  echo ".PHONY: all"
  printf 'all:'
  ((${#model_order[@]} == 0)) || printf ' model-%s' "${model_order[@]}"
  printf ' gen-%s' "${gen_order[@]}"
  for test in "${TESTS[@]}"; do
    for kind in ${test_runs[$test]}; do
      printf ' run-%s-%s' "$test" "$kind"
    done
  done
  printf '\n'
  for key in "${!model_command[@]}"; do
    printf 'model-%s:\n\t+@%q --build %q %q %s\n' "$key" "$0" "$TEST_ROOT" "$MODEL_ROOT" "$key"
  done
  for test in "${TESTS[@]}"; do
    printf 'gen-%s:%s\n\t@%q --generate %q %q %s\n' "$test" \
      "${gen_after[$test]:+ gen-${gen_after[$test]}}" "$0" "$TEST_ROOT" "$MODEL_ROOT" "$test"
    for kind in ${test_runs[$test]}; do
      printf 'run-%s-%s: gen-%s' "$test" "$kind" "$test"
      [[ $kind != verilator ]] || printf ' model-%s' "${test_model[$test]}"
      printf '\n\t@%q --run %q %q %s %s\n' "$0" "$TEST_ROOT" "$MODEL_ROOT" "$test" "$kind"
    done
  done
} >"$schedule"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s -k -j "$JOBS" -f "$schedule" all

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

passed=0
failed=0
xfail=0
xpass=0
: >"$TEST_ROOT/times.txt"
for test in "${TESTS[@]}"; do
  for kind in ${test_runs[$test]}; do
    result=$TEST_ROOT/$test/$kind.result
    if ! read -r outcome seconds cpu 2>/dev/null <"$result"; then
      outcome=FAIL
      seconds=0
      echo "FAIL $test [$kind] (no result)"
    fi
    echo "$seconds ${cpu:-0} $kind $test" >>"$TEST_ROOT/times.txt"
    case $outcome in
      PASS) ((passed += 1)) ;;
      XPASS) ((passed += 1, xpass += 1)) ;;
      XFAIL) ((xfail += 1)) ;;
      *) ((failed += 1)) ;;
    esac
  done
done
for test in "${TESTS[@]}"; do
  echo "$(cat "$TEST_ROOT/$test/gen.time" 2>/dev/null || echo 0)" \
    "$(cat "$TEST_ROOT/$test/gen.cpu" 2>/dev/null || echo 0) gen $test" >>"$TEST_ROOT/times.txt"
done
for key in "${!model_command[@]}"; do
  echo "$(cat "$MODEL_ROOT/$key.time" 2>/dev/null || echo 0)" \
    "$(cat "$MODEL_ROOT/$key.cpu" 2>/dev/null || echo 0) build ${model_name[$key]}-$key" \
    >>"$TEST_ROOT/times.txt"
done
sort -k2,2rn -k1,1rn -o "$TEST_ROOT/times.txt" "$TEST_ROOT/times.txt"

# CPU minutes by kind of step, from the columns wall, CPU, kind, name
cpu_line=$(awk '{ cpu[$3] += $2; total += $2 }
  END { printf "test: CPU minutes: generation %.1f, Verilator builds %.1f, simulator %.1f,",
               cpu["gen"] / 60, cpu["build"] / 60, cpu["sim"] / 60
        printf " Verilator runs %.1f, total %.1f\n", cpu["verilator"] / 60, total / 60 }' \
  "$TEST_ROOT/times.txt")

if [[ $CLEAN_PASSED == 1 ]]; then
  for key in "${!model_command[@]}"; do
    rm -rf "${MODEL_ROOT:?}/$key"
  done
  rm -rf "${MODEL_ROOT:?}/runtime"
fi

{
  echo "$cpu_line"
  echo "$xfail xfail, $xpass xpass"
  echo "$passed passed, $failed failed"
} | tee "$TEST_ROOT/summary.txt"

((failed == 0))
