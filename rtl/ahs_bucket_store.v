// ============================================================================
// ahs_bucket_store.v : bucket fill counters and bank SRAM
// ============================================================================
module ahs_bucket_store #(
    parameter BANK_ID = 0,
    parameter BANKS   = 4,
    parameter LANES   = 3,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,

    // ordered stream from the router
    input  wire                   st_valid,
    input  wire [1:0]             st_op,
    input  wire [29:0]            st_seq,
    input  wire [26:0]            st_entry,
    output wire                   st_ready,

    // token results
    output wire                   close_valid,
    output wire [29:0]            close_seq,
    output wire                   probe_valid,
    output wire                   newest_valid,
    output wire [29:0]            newest_seq,
    output wire                   occupied,

    // read command and result
    input  wire                   rd_cmd_valid,
    input  wire [29:0]            rd_cmd_seq,
    output wire                   rd_cmd_ready,
    output wire                   rd_count_valid,
    output wire [6:0]             rd_count,
    output wire                   rd_lost,
    output wire                   rd_done,

    // lane FIFO to the packer
    output wire                   lane_valid,
    output wire [26:0]            lane_entry,
    input  wire                   lane_ready,

    output wire [LANES-1:0]       ev_overflow,
    output wire [LANES-1:0]       ev_stored
);
endmodule
