// ============================================================================
// fakeram7_2048x39.v : behavioral model of the 2048 x 39 SRAM macro
// ============================================================================
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

    // verilog_format: off
    localparam WIDTH = 39;
    localparam DEPTH = 2048;
    // verilog_format: on

    reg [WIDTH-1:0] mem[0:DEPTH-1];

    // Write cycle
    always @(posedge clk) begin
        if (ce_in && we_in) begin
            mem[addr_in] <= wd_in;
        end
    end

    // The macro drives rd_out at every clock edge, so the word is valid only
    // in the cycle after its read. Write and idle cycles drive X here, so a
    // design that samples the bus later fails in simulation.
    always @(posedge clk) begin
        if (ce_in && !we_in) begin
            rd_out <= mem[addr_in];
        end else begin
            rd_out <= {WIDTH{1'bx}};
        end
    end

endmodule
