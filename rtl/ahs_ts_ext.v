// ============================================================================
// ahs_ts_ext.v : timestamp unwrap and window classification
// ============================================================================
module ahs_ts_ext #(
    parameter LINK_ID = 0,
    parameter BUCKETS = 256
) (
    input  wire                   clk,
    input  wire                   rst_n,

    input  wire                   in_valid,
    input  wire [34:0]            in_data,
    output wire                   in_ready,

    // time base and window
    input  wire [31:0]            ref_time,
    input  wire                   time_valid,
    input  wire [29:0]            seq_base,
    input  wire [29:0]            close_seq,
    input  wire [29:0]            window_end,

    // to the bank router
    output wire                   out_valid,
    output wire [29:0]            out_seq,
    output wire [26:0]            out_entry,
    input  wire                   out_ready,

    // run marker held at the head
    output wire                   mk_valid,
    output wire [1:0]             mk_cmd,
    output wire [31:0]            mk_offset,
    input  wire                   mk_release,

    output wire                   ev_late,
    output wire                   ev_early
);
endmodule
