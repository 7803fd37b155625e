// ============================================================================
// ahs_cdb_framer.v : output FIFO and link frame generator
// ============================================================================
module ahs_cdb_framer (
    input wire clk,
    input wire rst_n,

    // matched hits from the buffer
    input  wire        of_valid,
    input  wire [31:0] of_hit,
    output wire        of_room,

    // settings and epoch
    input wire [ 4:0] cfg_frame_max,
    input wire [15:0] cfg_idle_frame,
    input wire        epoch,
    input wire        ts_reset_event,

    // link bytes
    output wire [7:0] link_data,
    output wire       link_k,

    // events and status
    output wire       ev_sent,
    output wire       ev_frame,
    output wire       ev_out_flush,
    output wire [5:0] out_flush_count,
    output wire       empty
);

    assign of_room         = 1'b0;
    assign link_data       = 8'd0;
    assign link_k          = 1'b0;
    assign ev_sent         = 1'b0;
    assign ev_frame        = 1'b0;
    assign ev_out_flush    = 1'b0;
    assign out_flush_count = 6'd0;
    assign empty           = 1'b0;

endmodule
