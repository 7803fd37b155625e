+incdir+rtl/include
rtl/ahs_sync_bit.v
rtl/ahs_reset_sync.v
rtl/ahs_sp_ram.v
rtl/ahs_dc_ram.v
rtl/ahs_xing_ctrl.v
rtl/ahs_tick_sync.v
rtl/ahs_link_rx.v
rtl/ahs_run_ctrl.v
rtl/ahs_link_regs.v
rtl/ahs_link_cdc.v
rtl/ahs_hit_filter.v
rtl/ahs_ts_ext.v
rtl/ahs_bank_router.v
rtl/ahs_bucket_store.v
rtl/ahs_epoch_fifo.v
rtl/ahs_seq_time.v
rtl/ahs_seq_read.v
rtl/ahs_readout_seq.v
rtl/ahs_slice_packer.v
rtl/ahs_apb_slave.v
rtl/ahs_ctrl_status.v
rtl/ahs_top.v
