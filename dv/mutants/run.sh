#!/usr/bin/env bash
# ============================================================================
# run.sh : applies each mutant to a copy and runs its test
# ============================================================================
# Arguments: the build folder, then optionally mutant ids. A mutant is killed
# when its test fails or its cycle watchdog fires. A row whose test is equiv
# passes only when equiv.sh proves the mutated module equal to the original.
# The line is found by its text, so edits elsewhere in the file do not move
# it.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "$1"); shift
table=$root/dv/mutants/mutants.tsv
mkdir -p "$build"
killed=0; survived=0; broken=0; waived=0; known=0; equivalent=0

# Fields are split on a non-blank separator, because tab is a blank to read
# and an empty replacement field would vanish.
while IFS= read -r row; do
    IFS=$'\x1f' read -r id kind file line old new test text <<< "${row//$'\t'/$'\x1f'}"
    [[ "$id" == \#* || -z "$id" ]] && continue
    [ $# -gt 0 ] && [[ " $* " != *" $id "* ]] && continue
    if [ "$test" = waived ]; then
        echo "WAIVED $id $file:$line (reason in the table)"; waived=$((waived + 1)); continue
    fi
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
        echo "GONE $id $file:$line"; broken=$((broken + 1)); continue
    fi
    if [ "$test" = equiv ]; then
        if bash "$root/dv/mutants/equiv.sh" "$root" "$work" "$file"; then
            echo "EQUIVALENT $id $file:$line (proved)"; equivalent=$((equivalent + 1))
        else
            echo "SURVIVED $id $kind $file:$line equivalence not proved ($work/equiv.log)"
            survived=$((survived + 1))
        fi
        continue
    fi
    if make -s -C "$work" mutant-test MUTANT_TEST="$test" > "$work/run.log" 2>&1; then
        if [[ " ${KNOWN_SURVIVORS:-} " == *" $id "* ]]; then
            echo "known issue: $id survived, listed in the README"; known=$((known + 1))
        else
            echo "SURVIVED $id $kind $file:$line $test"; survived=$((survived + 1))
        fi
    elif grep -q "MUTANT-BUILD-ERROR" "$work/run.log"; then
        echo "NOBUILD $id $file:$line"; broken=$((broken + 1))
    else
        echo "KILLED $id $kind $file:$line $test"; killed=$((killed + 1))
    fi
done < "$table"

echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $known known survivors, $waived waived, $broken not built or gone"
[ $survived -eq 0 ] && [ $broken -eq 0 ]
