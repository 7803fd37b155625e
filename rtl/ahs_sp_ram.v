// ============================================================================
// ahs_sp_ram.v : single-port RAM wrapper
// ============================================================================
module ahs_sp_ram #(
    parameter DEPTH = 8192,
    parameter WIDTH = 27
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [WIDTH-1:0]         wdata,
    output wire [WIDTH-1:0]         rdata
);
endmodule
