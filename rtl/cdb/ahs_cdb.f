+incdir+rtl/include
+incdir+rtl/cdb/include
rtl/ahs_reset_sync.v
rtl/ahs_apb_slave.v
rtl/ahs_dc_ram.v
rtl/cdb/ahs_cdb_timebase.v
rtl/cdb/ahs_cdb_eoc_read.v
rtl/cdb/ahs_cdb_trigger.v
rtl/cdb/ahs_cdb_rf_ram.v
rtl/cdb/ahs_cdb_buffer.v
rtl/cdb/ahs_cdb_framer.v
rtl/cdb/ahs_cdb_regs.v
rtl/cdb/ahs_cdb_top.v
