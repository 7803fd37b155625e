// ============================================================================
// ahs_cdb_buffer.v : hit buffer FIFO and head decision
// ============================================================================
module ahs_cdb_buffer #(
    parameter DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,

    // hits from the reader
    input  wire        wr_valid,
    input  wire [31:0] wr_hit,
    input  wire [16:0] wr_birth,
    output wire        buf_full,

    // time and settings
    input wire [16:0] now,
    input wire        cfg_mode,
    input wire [ 9:0] cfg_decide_age,
    input wire [10:0] cfg_age_limit,
    input wire        ts_reset_event,

    // decision ring lookup
    output wire [10:0] look_ts,
    input  wire        look_bit,

    // matched hits to the output FIFO
    output wire        of_valid,
    output wire [31:0] of_hit,
    input  wire        of_room,

    // status and events
    output wire [12:0] level,
    output wire        empty,
    output wire        ev_discard,
    output wire        ev_expired,
    output wire        ev_flush,
    output wire [12:0] flush_count
);

    assign buf_full    = 1'b0;
    assign look_ts     = 11'd0;
    assign of_valid    = 1'b0;
    assign of_hit      = 32'd0;
    assign level       = 13'd0;
    assign empty       = 1'b0;
    assign ev_discard  = 1'b0;
    assign ev_expired  = 1'b0;
    assign ev_flush    = 1'b0;
    assign flush_count = 13'd0;

endmodule
