+incdir+rtl/include
rtl/ahs_sp_ram.v
dv/models/fakeram7_2048x39.v
rtl/ahs_bank_router.v
rtl/ahs_bucket_store.v
rtl/sva/ahs_bank_router_chk.sv
rtl/sva/ahs_bucket_store_chk.sv
rtl/sva/ahs_bank_router_cov.sv
rtl/sva/ahs_bucket_store_cov.sv
dv/unit/store/tb_store.sv
