[tasks]
ownership
reach

[options]
timeout 400
ownership: mode prove
ownership: depth 12
reach: mode cover
reach: depth 24

[engines]
smtbmc bitwuzla

[script]
ownership: read_slang -D FORMAL -I rtl/tf/include --top ahs_tf_slots_fv -G H=4 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_hit_store.v formal/ahs_tf_slots_fv.sv
reach: read_slang -D FORMAL -D TF_REACH -I rtl/tf/include --top ahs_tf_slots_fv -G H=4 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_hit_store.v formal/ahs_tf_slots_fv.sv
prep -top ahs_tf_slots_fv

[files]
rtl
formal
