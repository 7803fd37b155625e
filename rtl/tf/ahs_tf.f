+incdir+rtl/tf/include
rtl/ahs_reset_sync.v
rtl/ahs_dc_ram.v
rtl/ahs_apb_slave.v
rtl/tf/ahs_tf_slice_rx.v
rtl/tf/ahs_tf_geom.v
rtl/tf/ahs_tf_hit_store.v
rtl/tf/ahs_tf_popcount.v
rtl/tf/ahs_tf_seed_scan.v
rtl/tf/ahs_tf_mul.v
rtl/tf/ahs_tf_delay.v
rtl/tf/ahs_tf_pair_lane.v
rtl/tf/ahs_tf_pair_narrow.v
rtl/tf/ahs_tf_pair_enum.v
rtl/tf/ahs_tf_fit_rom.v
rtl/tf/ahs_tf_add.v
rtl/tf/ahs_tf_rsqrt.v
rtl/tf/ahs_tf_recip.v
rtl/tf/ahs_tf_fit.v
rtl/tf/ahs_tf_track_out.v
rtl/tf/ahs_tf_regs.v
rtl/tf/ahs_tf_top.v
