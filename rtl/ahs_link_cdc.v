// ============================================================================
// ahs_link_cdc.v : link to sort FIFO with commit and rollback
// ============================================================================
module ahs_link_cdc #(
    parameter DEPTH = 64,
    parameter WIDTH = 35
) (
    // link side
    input  wire                   wr_clk,
    input  wire                   wr_hold,
    input  wire                   wr_clear,
    input  wire                   wr_push,
    input  wire [WIDTH-1:0]       wr_data,
    input  wire                   wr_commit,
    input  wire                   wr_rollback,
    output wire                   wr_full,

    // sort side
    input  wire                   rd_clk,
    input  wire                   rd_hold,
    input  wire                   rd_clear,
    output wire                   rd_valid,
    output wire [WIDTH-1:0]       rd_data,
    input  wire                   rd_ready
);
endmodule
