// ============================================================================
// ahs_tick_sync.v : gray tick counter into the sort domain
// ============================================================================
module ahs_tick_sync (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   hold,
    input  wire                   clear,
    input  wire [31:0]            tick_gray,
    output wire [31:0]            tick,
    output wire                   tick_valid,
    output wire                   tick_jump
);
endmodule
