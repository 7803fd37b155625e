+incdir+rtl/include
+incdir+dv/chain
dv/tb/ahs_tb_pkg.sv
dv/model/ahs_model_pkg.sv
dv/cdb/model/ahs_cdb_model_pkg.sv
dv/bfm/ahs_link_bfm.sv
dv/bfm/ahs_apb_master.sv
dv/bfm/ahs_axis_sink.sv
dv/chain/tb_chain_cdb.sv
