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
    tf/*) list=$root/rtl/tf/ahs_tf.f ;;
    *)    list=$root/rtl/ahs.f ;;
esac
includes=$(grep '^+incdir+' "$list" | sed "s|^+incdir+|-I$root/|" | tr '\n' ' ')
others=$(grep -v '^+' "$list" | grep -v "/$module.v\$" | sed "s|^|$root/|" | tr '\n' ' ')

script=$work/equiv.ys
{
    for side in gold gate; do
        [ $side = gold ] && tree=$root || tree=$work
        echo "read_verilog -sv $includes -lib $others"
        echo "read_verilog -sv $includes $tree/rtl/$file"
        echo "hierarchy -top $module"
        echo "proc"
        echo "opt_clean"
        echo "rename $module $side"
        echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "async2sync"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_simple"
    echo "equiv_induct"
    echo "equiv_status -assert"
} > "$script"
yosys -q "$script" > "$work/equiv.log" 2>&1
