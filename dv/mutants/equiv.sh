#!/usr/bin/env bash
# ============================================================================
# equiv.sh : proves a mutated module equal to the original
# ============================================================================
# Arguments: the original tree, the mutated copy and the file under rtl/. The
# module of that file is read from both trees with every other module of its
# file list as a black box, and Yosys proves the two equal. Exit 0 only when
# every equivalence point is proved.
set -u
root=$1; work=$2; file=$3
module=$(basename "$file" .v)
case "$file" in
    tf/*)  list=$root/rtl/tf/ahs_tf.f ;;
    cdb/*) list=$root/rtl/cdb/ahs_cdb.f ;;
    *)    list=$root/rtl/ahs.f ;;
esac
includes=$(grep '^+incdir+' "$list" | sed "s|^+incdir+|-I$root/|" | tr '\n' ' ')
others=$(grep -v '^+' "$list" | grep -v "/$module.v\$" | sed "s|^|$root/|" | tr '\n' ' ')

# Three ways are tried in turn, and the first proof passes. The first keeps
# the other modules as black boxes and matches every named net. The second
# reads the submodules and flattens, and matches ports and register outputs
# only, because a mutant of a default branch or of a condition that only an
# unused net sees leaves that net different. The third matches ports only,
# for a mutant that changes a register whose value is never used.
# proof_script MODE: MODE is boxes, registers or ports
proof_script() {
    local mode=$1 side tree lib
    [ "$mode" = boxes ] && lib="-lib" || lib=""
    for side in gold gate; do
        [ $side = gold ] && tree=$root || tree=$work
        [ "$mode" = boxes ] && echo "read_verilog -sv $includes -lib $others" \
                           || echo "read_verilog -sv $includes $others"
        echo "read_verilog -sv $includes $tree/rtl/$file"
        echo "hierarchy -top $module"
        echo "proc"
        [ "$mode" = boxes ] || echo "flatten"
        echo "opt_clean"
        echo "rename $module $side"
        echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    case $mode in
        registers) echo 'rename -hide gate/w:* gate/i:* gate/o:* %u gate/t:$*dff* %co:+[Q] %u %d' ;;
        ports)     echo 'rename -hide gate/w:* gate/i:* gate/o:* %u %d' ;;
    esac
    echo "async2sync"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_simple"
    echo "equiv_induct"
    echo "equiv_status -assert"
}

: > "$work/equiv.log"
for mode in boxes registers ports; do
    proof_script $mode > "$work/equiv.$mode.ys"
    echo "equiv: $mode" >> "$work/equiv.log"
    yosys -q "$work/equiv.$mode.ys" >> "$work/equiv.log" 2>&1 && exit 0
done
exit 1
