[tasks]
exactly_once
reach

[options]
timeout 400
exactly_once: mode prove
exactly_once: depth 4
reach: mode cover
reach: depth 30

[engines]
smtbmc bitwuzla

[script]
exactly_once: read_slang -D FORMAL -I rtl/tf/include --top ahs_tf_pairs_fv -G H=8 -G OUT_DEPTH=32 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_delay.v formal/ahs_tf_pair_lane_free.sv rtl/tf/ahs_tf_pair_narrow.v rtl/tf/ahs_tf_pair_enum.v formal/ahs_tf_pairs_fv.sv
reach: read_slang -D FORMAL -D TF_REACH -I rtl/tf/include --top ahs_tf_pairs_fv -G H=8 -G OUT_DEPTH=32 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_delay.v formal/ahs_tf_pair_lane_free.sv rtl/tf/ahs_tf_pair_narrow.v rtl/tf/ahs_tf_pair_enum.v formal/ahs_tf_pairs_fv.sv
prep -top ahs_tf_pairs_fv
# memories as flops, so that the proof can read the group FIFO's entries
memory_map
opt_clean

[files]
rtl
formal
