[tasks]
exactly_once
reach

[options]
timeout 400
exactly_once: mode prove
exactly_once: depth 3
reach: mode cover
reach: depth 20

[engines]
smtbmc bitwuzla

[script]
exactly_once: read_slang -D FORMAL -I rtl/tf/include --top ahs_tf_pairs_fv -G H=8 -G OUT_DEPTH=32 rtl/tf/ahs_tf_pair_enum.v formal/ahs_tf_pairs_fv.sv
reach: read_slang -D FORMAL -D TF_REACH -I rtl/tf/include --top ahs_tf_pairs_fv -G H=8 -G OUT_DEPTH=32 rtl/tf/ahs_tf_pair_enum.v formal/ahs_tf_pairs_fv.sv
prep -top ahs_tf_pairs_fv

[files]
rtl
formal
