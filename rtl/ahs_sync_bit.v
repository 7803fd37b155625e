// ============================================================================
// ahs_sync_bit.v : two-flop synchronizer
// ============================================================================
module ahs_sync_bit #(
    parameter WIDTH = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire [WIDTH-1:0]       d,
    output wire [WIDTH-1:0]       q
);
endmodule
