+incdir+rtl/include
rtl/ahs_sync_bit.v
rtl/ahs_reset_sync.v
rtl/ahs_dc_ram.v
rtl/ahs_xing_ctrl.v
rtl/ahs_link_cdc.v
rtl/sva/ahs_xing_ctrl_chk.sv
rtl/sva/ahs_link_cdc_chk.sv
dv/unit/cdc/tb_cdc.sv
