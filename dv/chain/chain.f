+incdir+rtl/include
+incdir+dv/chain
dv/tb/ahs_tb_pkg.sv
dv/model/ahs_model_pkg.sv
dv/tf/model/ahs_tf_model_pkg.sv
dv/tf/model/ahs_tf_accuracy_pkg.sv
dv/tf/tb/ahs_tf_tb_pkg.sv
dv/bfm/ahs_link_bfm.sv
dv/bfm/ahs_apb_master.sv
dv/bfm/ahs_axis_sink.sv
dv/tf/bfm/ahs_tf_track_sink.sv
dv/chain/tb_chain.sv
