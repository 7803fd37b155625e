[tasks]
exactly_once
reach

[options]
timeout 400
exactly_once: mode prove
exactly_once: depth 2
reach: mode cover
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
exactly_once: read_slang -D FORMAL -I rtl/tf/include --top ahs_tf_seed_scan -G H=8 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_popcount.v rtl/tf/ahs_tf_seed_scan.v formal/ahs_tf_scan_fv.sv
reach: read_slang -D FORMAL -D TF_REACH -I rtl/tf/include --top ahs_tf_seed_scan -G H=8 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_popcount.v rtl/tf/ahs_tf_seed_scan.v formal/ahs_tf_scan_fv.sv
prep -top ahs_tf_seed_scan

[files]
rtl
formal
