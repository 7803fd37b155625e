// ============================================================================
// ahs_reset_sync.v : asynchronous assert, synchronous release
// ============================================================================
module ahs_reset_sync (
    input  wire                   clk,
    input  wire                   rst_raw_n,
    output wire                   rst_n
);
endmodule
