#!/usr/bin/env bash
# ============================================================================
# run.sh : applies one mutant to a copy and runs its test
# ============================================================================
#   run.sh BUILD ID           applies one mutant to a copy and runs its test
#   run.sh summary FILE...    counts the verdict files of make mutants
#
# A mutant is killed when its test fails or its cycle watchdog fires. A row
# whose test is equiv passes only when equiv.sh proves the mutated module
# equal to the original. The line is found by its text, so edits elsewhere
# in the file do not move it.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
if [ "$1" = summary ]; then
    shift
    cat "$@" > /dev/null || echo "mutants: a run left no verdict"
    counts=$(cat "$@" 2>/dev/null | awk '{ n[$1]++ } END {
        printf "%d %d %d %d %d %d", n["KILLED"], n["EQUIVALENT"], n["SURVIVED"] + n["FAIL"], n["known"],
                                    n["WAIVED"], n["NOBUILD"] + n["GONE"] }')
    read -r killed equivalent survived known waived broken <<< "$counts"
    missing=$(( $# - $(cat "$@" 2>/dev/null | wc -l) ))
    echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $known known survivors, $waived waived, $broken not built or gone"
    [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$missing" -eq 0 ]
    exit
fi

# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------
build=$(realpath -m "$1"); want=$2
mkdir -p "$build"
report() { echo "$1" | tee "$build/$want.verdict"; }

# Fields are split on a non-blank separator, because tab is a blank to read
# and an empty replacement field would vanish.
row=$(awk -F'\t' -v id="$want" '$1 == id' "$table")
[ -n "$row" ] || { report "FAIL $want (no row in $table)"; exit 0; }
IFS=$'\x1f' read -r id kind file line old new test text <<< "${row//$'\t'/$'\x1f'}"
if [ "$test" = waived ]; then
    report "WAIVED $id $file:$line (reason in the table)"; exit 0
fi
# ----------------------------------------------------------------------------
# Mutated copy
# ----------------------------------------------------------------------------
work=$build/$id
rm -rf "$work"; mkdir -p "$work"
cp -r "$root/rtl" "$root/dv" "$root/include" "$root/syn" "$root/tools" "$root/Makefile" "$work/"
if ! python3 - "$work/rtl/$file" "$line" "$old" "$new" "$text" <<'PY'
import sys
path, line, old, new, text = sys.argv[1:]
lines = open(path).read().split("\n")
near = sorted(range(len(lines)), key=lambda i: abs(i + 1 - int(line)))
hit = next((i for i in near if lines[i].strip() == text), None)
if hit is None:
    sys.exit(1)
code, sep, comment = lines[hit].partition("//")
lines[hit] = code.replace(old, new, 1) + sep + comment
open(path, "w").write("\n".join(lines))
PY
then
    report "GONE $id $file:$line"; exit 0
fi

# ----------------------------------------------------------------------------
# Equivalence proof or test
# ----------------------------------------------------------------------------
if [ "$test" = equiv ]; then
    if bash "$root/dv/mutants/equiv.sh" "$root" "$work" "$file"; then
        report "EQUIVALENT $id $file:$line (proved)"
    else
        report "SURVIVED $id $kind $file:$line equivalence not proved ($work/equiv.log)"
    fi
elif make -s -C "$work" mutant-test MUTANT_TEST="$test" > "$work/run.log" 2>&1; then
    if [[ " ${KNOWN_SURVIVORS:-} " == *" $id "* ]]; then
        report "known issue: $id survived, listed in the README"
    else
        report "SURVIVED $id $kind $file:$line $test"
    fi
elif grep -q "MUTANT-BUILD-ERROR" "$work/run.log"; then
    report "NOBUILD $id $file:$line"
else
    report "KILLED $id $kind $file:$line $test"
fi
