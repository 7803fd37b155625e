[tasks]
step

[options]
timeout 400
mode prove
step: depth 4

[engines]
smtbmc bitwuzla

[script]
step: read_slang -D FORMAL -I rtl/include --top ahs_ctrl_status -G LINKS=2 -G BANKS=2 -G BUCKETS=8 -G SLOTS=4 rtl/ahs_sync_bit.v rtl/ahs_apb_slave.v rtl/ahs_ctrl_status.v formal/ahs_ctrl_status_fv.sv
prep -top ahs_ctrl_status

[files]
rtl
formal
