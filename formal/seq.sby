[tasks]
time
read
control

[options]
timeout 400
mode prove
time: depth 8
read: depth 8
control: depth 12

[engines]
smtbmc bitwuzla

[script]
time: read_slang -D FORMAL -D SEQ_ORDER_ONLY -I rtl/include --top ahs_seq_time rtl/ahs_epoch_fifo.v rtl/ahs_seq_time.v rtl/sva/ahs_seq_time_chk.sv formal/ahs_seq_time_fv.sv
time: prep -top ahs_seq_time
read: read_slang -D FORMAL -D SEQ_READ_ALONE -I rtl/include --top ahs_seq_read -G BANKS=2 -G BUCKETS=8 rtl/ahs_seq_read.v rtl/sva/ahs_seq_read_chk.sv formal/ahs_seq_read_fv.sv
read: prep -top ahs_seq_read
control: read_slang -D FORMAL -D SEQ_ORDER_ONLY -I rtl/include --top ahs_readout_seq -G LINKS=2 -G BANKS=2 -G BUCKETS=8 -G SLOTS=4 rtl/ahs_epoch_fifo.v rtl/ahs_seq_time.v rtl/ahs_seq_read.v rtl/ahs_readout_seq.v rtl/sva/ahs_seq_read_chk.sv rtl/sva/ahs_readout_seq_chk.sv formal/ahs_seq_read_fv.sv formal/ahs_readout_seq_fv.sv
control: prep -top ahs_readout_seq

[files]
rtl
formal
