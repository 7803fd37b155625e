#!/usr/bin/env bash
# ============================================================================
# run.sh : runs one formal proof and reports it
# ============================================================================
# Arguments: the build folder and one proof, as FILE or FILE:TASK of the
# .sby files in this folder. A proof passes only when the proof tool ends
# with PASS, so a failure, an undecided result, an error or a time-out fails
# the run. A cover task passes only when it reaches every cover statement.
# The verdict line also goes to BUILD/FILE.TASK.verdict for make formal.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "$1")
mkdir -p "$build"

run_one() {
    local proof=$1 file=${1%%:*} task= kind mode depth status seconds start
    [[ "$proof" == *:* ]] && task=${proof#*:}
    local name=${proof/:/.}
    local sby=$root/formal/$file.sby
    command -v sby   >/dev/null || { echo "FAIL $proof (sby not found)";   return; }
    command -v yosys >/dev/null || { echo "FAIL $proof (yosys not found)"; return; }
    [ -f "$sby" ] || { echo "FAIL $proof (no formal/$file.sby)"; return; }

    # kind from the options of the task, or of every task
    mode=$(awk -v t="$task" '/^\[/{s=$0} s=="[options]" && ($1=="mode" || $1==t":" && $2=="mode"){print $NF}' "$sby" | tail -1)
    depth=$(awk -v t="$task" '/^\[/{s=$0} s=="[options]" && ($1=="depth" || $1==t":" && $2=="depth"){print $NF}' "$sby" | tail -1)
    engine=$(awk '/^\[/{s=$0; next} s=="[engines]" && NF{print; exit}' "$sby")
    case "$mode" in
        prove) if [[ "$engine" == *pdr* ]]; then kind="induction by PDR, unbounded"; else kind="induction, depth $depth"; fi;;
        bmc)   kind="bounded, depth $depth";;
        cover) kind="reached within depth $depth";;
        *)     kind="unknown kind";;
    esac

    start=$(date +%s)
    (cd "$root" && sby -f -d "$build/$name" "formal/$file.sby" $task) > "$build/$name.log" 2>&1
    seconds=$(( $(date +%s) - start ))
    status=$(cat "$build/$name/status" 2>/dev/null | awk '{print $1}')
    if [ "$status" = PASS ]; then
        echo "PASS $proof ($kind, ${seconds} s)"
    else
        echo "FAIL $proof (${status:-NO RESULT}, $kind, ${seconds} s, $build/$name.log)"
    fi
}
line=$(run_one "$2")
echo "$line" | tee "$build/${2/:/.}.verdict"
