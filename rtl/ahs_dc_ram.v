// ============================================================================
// ahs_dc_ram.v : dual-clock flop RAM wrapper
// ============================================================================
module ahs_dc_ram #(
    parameter DEPTH = 64,
    parameter WIDTH = 35
) (
    input  wire                     wr_clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [WIDTH-1:0]         wr_data,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0]         rd_data
);
endmodule
