// ============================================================================
// fakeram7_2048x39.v : port view of the ASAP7 2048x39 SRAM macro
// ============================================================================
// Port list only, so that lint and synthesis keep the macro as a box.
module fakeram7_2048x39 (
    output wire [38:0] rd_out,
    input  wire [10:0] addr_in,
    input  wire        we_in,
    input  wire [38:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
endmodule
