// ============================================================================
// fakeregfile_128x64.v : port view of the ASAP7 128x64 register file
// ============================================================================
// Port list only, so that lint and synthesis keep the macro as a box.
module fakeregfile_128x64 (
    output wire [63:0] rdata_out,
    input  wire [63:0] wdata_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wmask_in,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire        wclk,
    input  wire        rclk
);
endmodule
