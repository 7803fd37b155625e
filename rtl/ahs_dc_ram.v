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
    input  wire [        WIDTH-1:0] wr_data,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

    // Storage is not reset. The read side addresses only entries whose
    // write has been published to it through a synchronized pointer.
    reg [WIDTH-1:0] mem[0:DEPTH-1];

    always @(posedge wr_clk) begin
        if (wr_en) begin
            mem[wr_addr] <= wr_data;
        end
    end

    assign rd_data = mem[rd_addr];

endmodule
