#!/usr/bin/env bash
# ============================================================================
# regress.sh : verdict of one check run and summary of a group
# ============================================================================
#   regress.sh verdict NAME LOG EXIT KNOWN_FAIL
#   regress.sh summary GROUP VERDICT_FILE...
#   regress.sh slot DIR COUNT COMMAND...
#
# A run passes only when it exits 0 and its log holds a summary line that
# reports zero failed checks. NAME is "test simulator" or, at an end build,
# "test build simulator". A failure is a known issue when KNOWN_FAIL lists
# test or test:simulator, or test:build at an end build.
set -u

# ----------------------------------------------------------------------------
# Limited slots
# ----------------------------------------------------------------------------
# Runs COMMAND once one of COUNT lock files in DIR is free. A testbench model
# build compiles one C++ file of up to 3 GB, so the builds that make -j starts
# together are held to a few at a time to stay within the machine's memory.
if [ "$1" = slot ]; then
    dir=$2 count=$3; shift 3
    mkdir -p "$dir"
    while :; do
        for index in $(seq 1 "$count"); do
            exec 9> "$dir/$index"
            if flock -n 9; then
                "$@"
                exit $?
            fi
            exec 9>&-
        done
        sleep 1
    done
fi

# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------
if [ "$1" = verdict ]; then
    name=$2 log=$3 status=$4 known_fail=${5:-}
    read -r test second third <<< "$name"
    if [ -n "$third" ]; then
        keys="$test:$second"
    else
        keys="$test $test:${second%.rand}"
    fi
    listed=0
    for key in $keys; do
        [[ " $known_fail " == *" $key "* ]] && listed=1
    done
    if [ "$status" -eq 0 ] && grep -Eq '^[0-9]+ passed, 0 failed' "$log"; then
        line="PASS $name"
    elif [ $listed -eq 1 ]; then
        line="known issue: $name (exit $status, $log)"
    else
        line="FAIL $name (exit $status, $log)"
    fi
    echo "$line" | tee "$log.verdict"
    exit 0
fi

# ----------------------------------------------------------------------------
# Group summary
# ----------------------------------------------------------------------------
group=$2; shift 2
passed=0; failed=0; known=0
for file in "$@"; do
    if ! read -r verdict _ 2>/dev/null < "$file"; then
        echo "FAIL ${file%.verdict} (the run left no verdict)"; failed=$((failed + 1))
    elif [ "$verdict" = PASS ]; then
        passed=$((passed + 1))
    elif [ "$verdict" = known ]; then
        known=$((known + 1))
    else
        failed=$((failed + 1))
    fi
done
[ $known -eq 0 ] || echo "$group: $known runs failed as known issues listed in the README"
echo "$group: $passed passed, $failed failed"
[ $failed -eq 0 ]
