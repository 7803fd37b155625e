+incdir+rtl/include
+incdir+rtl/cdb/include
rtl/ahs_dc_ram.v
rtl/cdb/ahs_cdb_rf_ram.v
rtl/cdb/ahs_cdb_buffer.v
rtl/cdb/ahs_cdb_framer.v
dv/models/fakeregfile_128x64.v
rtl/cdb/sva/ahs_cdb_rf_ram_chk.sv
rtl/cdb/sva/ahs_cdb_buffer_chk.sv
rtl/cdb/sva/ahs_cdb_framer_chk.sv
dv/cdb/unit/buffer/tb_cdb_buffer.sv
