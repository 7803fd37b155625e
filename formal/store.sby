[tasks]
fill
progress
count

[options]
timeout 400
mode prove
fill: depth 4
progress: depth 20
count: depth 6

[engines]
smtbmc bitwuzla

[script]
fill: read_slang -D FORMAL --top ahs_bucket_store -G BANK_ID=0 -G BANKS=2 -G LANES=1 -G BUCKETS=8 -G SLOTS=4 -I rtl/include rtl/ahs_sp_ram.v rtl/ahs_bucket_store.v formal/ahs_store_fv.sv
progress: read_slang -D FORMAL -D STORE_PROGRESS --top ahs_bucket_store -G BANK_ID=0 -G BANKS=2 -G LANES=1 -G BUCKETS=8 -G SLOTS=4 -I rtl/include rtl/ahs_sp_ram.v rtl/ahs_bucket_store.v formal/ahs_store_fv.sv
count: read_slang -D FORMAL -D STORE_COUNT --top ahs_bucket_store -G BANK_ID=0 -G BANKS=2 -G LANES=1 -G BUCKETS=8 -G SLOTS=4 -I rtl/include rtl/ahs_sp_ram.v rtl/ahs_bucket_store.v formal/ahs_store_fv.sv
prep -top ahs_bucket_store

[files]
rtl
formal
