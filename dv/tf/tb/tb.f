+incdir+dv/tf/tests
dv/tb/ahs_tb_pkg.sv
dv/tf/model/ahs_tf_model_pkg.sv
dv/tf/model/ahs_tf_accuracy_pkg.sv
dv/tf/tb/ahs_tf_tb_pkg.sv
dv/bfm/ahs_apb_master.sv
dv/tf/bfm/ahs_tf_slice_src.sv
dv/tf/bfm/ahs_tf_track_sink.sv
dv/tf/tb/tb_tf_top.sv
dv/tf/probe/ahs_tf_loop_probe.sv
