[tasks]
accounting
deep
reach

[options]
timeout 400
accounting: mode bmc
accounting: depth 23
deep: mode bmc
deep: depth 27
deep: timeout 3600
reach: mode cover
reach: depth 27

[engines]
smtbmc yices

[script]
accounting: read_slang -D FORMAL --top ahs_top -G LINKS=2 -G BANKS=2 -G BUCKETS=8 -G SLOTS=4 -f rtl/ahs.f formal/ahs_top_fv.sv
deep: read_slang -D FORMAL --top ahs_top -G LINKS=2 -G BANKS=2 -G BUCKETS=8 -G SLOTS=4 -f rtl/ahs.f formal/ahs_top_fv.sv
reach: read_slang -D FORMAL -D REACH --top ahs_top -G LINKS=2 -G BANKS=2 -G BUCKETS=8 -G SLOTS=4 -f rtl/ahs.f formal/ahs_top_fv.sv
hierarchy -top ahs_top
proc
# cut points: reset synchronizer, crossings, time synchronizer, filters, extenders, registers, packer
cutpoint w:sort_rst_sync_n
cutpoint w:ext_valid w:ext_seq w:ext_entry w:mk_valid w:mk_cmd w:mk_offset
cutpoint w:ev_masked w:ev_range w:ev_late_ext w:ev_early
cutpoint w:sort_tick w:sort_tick_valid w:sort_tick_jump
cutpoint w:sort_xing_hold w:sort_xing_clear w:sort_sees_link_reset
cutpoint w:cfg_lateness w:cfg_quota
cutpoint w:run_cmd_ready w:run_active w:apb_prdata w:apb_pready w:apb_pslverr
cutpoint w:desc_ready w:lane_ready w:m_axis_tvalid w:m_axis_tdata w:m_axis_tkeep w:m_axis_tlast w:m_axis_tuser
prep -top ahs_top

[files]
rtl
formal
