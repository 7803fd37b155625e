#!/usr/bin/env bash
# ============================================================================
# regress.sh : top-level tests in both simulators
# ============================================================================
# Arguments are test names. BUILD, SEED, JOBS, SIM_CMD, VERILATED and
# KNOWN_FAIL come from the Makefile, and TAG and VERILATED_ARGS name and set up
# the random-start variant. SIMS picks the simulators, both by default. A run
# passes only when it exits 0 and its log ends with a summary line reporting
# zero failed checks. Each Verilator run writes its coverage data to
# COVERAGE_DIR, and a stale file is removed first so that a run that writes
# none leaves none.
set -u
out="$BUILD/sim/logs"
mkdir -p "$out"

run_one() {
    local test=$1 sim=$2 log="$out/$1.$2$TAG.log" status
    if [ "$sim" = verilator ]; then
        rm -f "$COVERAGE_DIR/$test$TAG.dat"
        "$VERILATED" $VERILATED_ARGS +TEST="$test" +SEED="$SEED" \
            +verilator+coverage+file+"$COVERAGE_DIR/$test$TAG.dat" > "$log" 2>&1
    else
        $SIM_CMD "$SEED" +TEST="$test" +SEED="$SEED" > "$log" 2>&1
    fi
    status=$?
    if [ $status -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed' "$log"; then
        echo "PASS $test $sim$TAG"
    else
        echo "FAIL $test $sim$TAG (exit $status, $log)"
    fi
}
export -f run_one
TAG=${TAG:-}
VERILATED_ARGS=${VERILATED_ARGS:-}
SIMS=${SIMS:-verilator sim}
COVERAGE_DIR=${COVERAGE_DIR:-$BUILD/coverage}
mkdir -p "$COVERAGE_DIR"
export out VERILATED SIM_CMD SEED TAG VERILATED_ARGS COVERAGE_DIR

results=$(for test in "$@"; do for sim in $SIMS; do echo "$test $sim"; done; done |
          xargs -P "$JOBS" -n 2 bash -c 'run_one "$0" "$1"' | sort)
echo "$results"

passed=0; failed=0; known=0
while read -r verdict test sim _; do
    sim=${sim%"$TAG"}
    [ -z "$verdict" ] && continue
    if [ "$verdict" = PASS ]; then
        passed=$((passed + 1))
    elif [[ " $KNOWN_FAIL " == *" $test:$sim "* || " $KNOWN_FAIL " == *" $test "* ]]; then
        known=$((known + 1))
        echo "known issue: $test $sim"
    else
        failed=$((failed + 1))
    fi
done <<< "$results"

echo "known issues: $known runs failed as listed in the README and are not counted below"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
