// ============================================================================
// ahs_ts_ext_cov.sv : unwrap and window cover points
// ============================================================================
module ahs_ts_ext_cov #(
    parameter BUCKETS = 256
) (
    input wire        clk,
    input wire        rst_n,
    input wire        unwrap_valid,
    input wire [ 1:0] unwrap_sel,
    input wire        class_valid,
    input wire        class_old,
    input wire        time_valid,
    input wire        class_early,
    input wire [29:0] class_seq,
    input wire [29:0] close_seq,
    input wire [29:0] window_end
);

    localparam integer BUCKETS_I = BUCKETS;
    localparam [29:0] SPAN = BUCKETS_I[29:0];
    localparam [29:0] INDEX_MASK = SPAN - 30'd1;

    // An early hit aliases onto an unread bucket when its ring index lies
    // between P and C.
    wire [29:0] read_seq = window_end - SPAN;
    wire [29:0] alias_offset = (class_seq - read_seq) & INDEX_MASK;
    wire [29:0] unread = close_seq - read_seq;

    // verilog_format: off
    c_wrap_previous_lap :
    cover property (@(posedge clk) disable iff (!rst_n) unwrap_valid && (unwrap_sel == 2'b01));

    c_wrap_next_lap :
    cover property (@(posedge clk) disable iff (!rst_n) unwrap_valid && (unwrap_sel == 2'b10));

    c_late_old_epoch :
    cover property (@(posedge clk) disable iff (!rst_n) class_valid && class_old);

    c_late_time_invalid :
    cover property (@(posedge clk) disable iff (!rst_n) class_valid && !time_valid);

    c_alias_unread :
    cover property (@(posedge clk) disable iff (!rst_n)
        class_valid && class_early && (alias_offset < unread));
    // verilog_format: on

endmodule

bind ahs_ts_ext ahs_ts_ext_cov #(
    .BUCKETS(BUCKETS)
) u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .unwrap_valid(in_hit),
    .unwrap_sel  (unwrap_sel),
    .class_valid (valid_b),
    .class_old   (old_b),
    .time_valid  (time_valid),
    .class_early (early),
    .class_seq   (seq_b),
    .close_seq   (close_seq),
    .window_end  (window_end)
);
