[tasks]
formal_build
two_lanes

[options]
timeout 400
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
formal_build: read_slang -D FORMAL -I rtl/include --top ahs_bank_router -G BANK_ID=0 -G LANES=1 -G BUCKETS=8 -G SLOTS=4 rtl/ahs_bank_router.v formal/ahs_router_fv.sv
two_lanes: read_slang -D FORMAL -I rtl/include --top ahs_bank_router -G BANK_ID=0 -G LANES=2 -G BUCKETS=8 -G SLOTS=4 rtl/ahs_bank_router.v formal/ahs_router_fv.sv
prep -top ahs_bank_router

[files]
rtl
formal
