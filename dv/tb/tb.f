+incdir+rtl/include
+incdir+dv/tests
dv/tb/ahs_tb_pkg.sv
dv/model/ahs_model_pkg.sv
dv/bfm/ahs_link_bfm.sv
dv/bfm/ahs_apb_master.sv
dv/bfm/ahs_axis_sink.sv
dv/tb/ahs_tb_cover.sv
dv/tb/tb_top.sv
