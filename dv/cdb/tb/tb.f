+incdir+dv/cdb/tests
dv/tb/ahs_tb_pkg.sv
dv/cdb/model/ahs_cdb_model_pkg.sv
dv/cdb/tb/ahs_cdb_tb_pkg.sv
dv/bfm/ahs_apb_master.sv
dv/cdb/bfm/ahs_cdb_matrix.sv
dv/cdb/bfm/ahs_cdb_trigger_src.sv
dv/cdb/bfm/ahs_cdb_link_mon.sv
dv/cdb/tb/tb_cdb_top.sv
