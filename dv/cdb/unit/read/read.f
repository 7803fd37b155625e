+incdir+rtl/cdb/include
rtl/cdb/ahs_cdb_eoc_read.v
rtl/cdb/ahs_cdb_trigger.v
rtl/cdb/sva/ahs_cdb_eoc_read_chk.sv
rtl/cdb/sva/ahs_cdb_eoc_read_cov.sv
rtl/cdb/sva/ahs_cdb_trigger_chk.sv
rtl/cdb/sva/ahs_cdb_trigger_cov.sv
dv/cdb/unit/read/tb_cdb_read.sv
