[tasks]
single
overlap
settle

[options]
timeout 400
mode bmc
single: depth 52
overlap: depth 52
settle: depth 180
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl/include --top ahs_xing_fv -G DEPTH=4 -G WIDTH=2 rtl/ahs_sync_bit.v rtl/ahs_dc_ram.v rtl/ahs_xing_ctrl.v rtl/ahs_link_cdc.v formal/ahs_xing_fv.sv
single: read_verilog -formal -D SINGLE_RESET formal/ahs_xing_env.v
overlap: read_verilog -formal formal/ahs_xing_env.v
settle: read_verilog -formal -D FIXED_CLOCKS -D SETTLE_CHECK formal/ahs_xing_env.v
prep -top ahs_xing_env

[files]
rtl
formal
