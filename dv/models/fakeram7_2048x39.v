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

    reg [38:0] mem[0:2047];

    // Write cycle
    always @(posedge clk) begin
        if (ce_in && we_in) begin
            mem[addr_in] <= wd_in;
        end
    end

    // rd_out keeps the last read word through write and idle cycles, so a
    // write never drives X or stale write data onto the read bus.
    always @(posedge clk) begin
        if (ce_in && !we_in) begin
            rd_out <= mem[addr_in];
        end
    end

endmodule
