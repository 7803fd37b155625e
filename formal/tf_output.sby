[tasks]
credits
order
progress
progress_reach
reach

[options]
timeout 400
credits: mode prove
credits: depth 4
order: mode prove
order: depth 2
progress: mode prove
progress: depth 4
progress_reach: mode cover
progress_reach: depth 40
reach: mode cover
reach: depth 44
reach: vcd off

[engines]
smtbmc bitwuzla

[script]
credits: read_slang -D FORMAL -I rtl/tf/include --top ahs_tf_output_fv -G H=8 -G OUT_DEPTH=32 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_delay.v formal/ahs_tf_pair_lane_free.sv rtl/tf/ahs_tf_pair_narrow.v rtl/tf/ahs_tf_pair_enum.v rtl/tf/ahs_tf_track_out.v formal/ahs_tf_fit_free.sv formal/ahs_tf_output_fv.sv
reach: read_slang -D FORMAL -D TF_REACH -I rtl/tf/include --top ahs_tf_output_fv -G H=8 -G OUT_DEPTH=32 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_delay.v formal/ahs_tf_pair_lane_free.sv rtl/tf/ahs_tf_pair_narrow.v rtl/tf/ahs_tf_pair_enum.v rtl/tf/ahs_tf_track_out.v formal/ahs_tf_fit_free.sv formal/ahs_tf_output_fv.sv
order: read_slang -D FORMAL -D TF_ORDER -I rtl/tf/include --top ahs_tf_output_fv -G H=8 -G OUT_DEPTH=32 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_delay.v formal/ahs_tf_pair_lane_free.sv rtl/tf/ahs_tf_pair_narrow.v rtl/tf/ahs_tf_pair_enum.v rtl/tf/ahs_tf_track_out.v formal/ahs_tf_fit_free.sv formal/ahs_tf_output_fv.sv
progress: read_slang -D FORMAL -D TF_PROGRESS -I rtl/tf/include --top ahs_tf_output_fv -G H=8 -G OUT_DEPTH=32 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_delay.v formal/ahs_tf_pair_lane_free.sv rtl/tf/ahs_tf_pair_narrow.v rtl/tf/ahs_tf_pair_enum.v rtl/tf/ahs_tf_track_out.v formal/ahs_tf_fit_free.sv formal/ahs_tf_output_fv.sv
progress_reach: read_slang -D FORMAL -D TF_PROGRESS -D TF_REACH -I rtl/tf/include --top ahs_tf_output_fv -G H=8 -G OUT_DEPTH=32 rtl/ahs_dc_ram.v rtl/tf/ahs_tf_delay.v formal/ahs_tf_pair_lane_free.sv rtl/tf/ahs_tf_pair_narrow.v rtl/tf/ahs_tf_pair_enum.v rtl/tf/ahs_tf_track_out.v formal/ahs_tf_fit_free.sv formal/ahs_tf_output_fv.sv
prep -top ahs_tf_output_fv
# memories as flops, so that bits no property reads are removed
memory_map
opt_clean

[files]
rtl
formal
