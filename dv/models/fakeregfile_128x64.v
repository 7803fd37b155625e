// ============================================================================
// fakeregfile_128x64.v : behavioral model of the 128 x 64 register file
// ============================================================================
module fakeregfile_128x64 (
    output reg  [63:0] rdata_out,
    input  wire [63:0] wdata_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wmask_in,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire        wclk,
    input  wire        rclk
);

    // verilog_format: off
    localparam WIDTH = 64;
    localparam DEPTH = 128;
    // verilog_format: on

    reg     [WIDTH-1:0] mem [0:DEPTH-1];
    integer             row;

    // ------------------------------------------------------------------------
    // Write port
    // ------------------------------------------------------------------------
    // Bits with their mask bit set are written. An unknown enable or address
    // corrupts the whole array, because the real macro could write any row.
    always @(posedge wclk) begin
        if (wen_in === 1'bx || (wen_in !== 1'b0 && ^waddr_in === 1'bx)) begin
            for (row = 0; row < DEPTH; row = row + 1) begin
                mem[row] <= {WIDTH{1'bx}};
            end
        end else if (wen_in) begin
            mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
        end
    end

    // ------------------------------------------------------------------------
    // Read port
    // ------------------------------------------------------------------------
    // The macro has only a clock-to-output arc from rclk, so rdata_out changes
    // at every read edge and holds a row for the one cycle after its read.
    // A cycle without a read drives X, as does a row written at the same
    // edge, whose bits the library leaves undefined. The collision check
    // looks at the write port's inputs at the read edge, so it assumes that
    // both clocks are driven by one net.
    always @(posedge rclk) begin
        if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
            if (wen_in !== 1'b0 && waddr_in == raddr_in) begin
                rdata_out <= mem[raddr_in] ^ (wmask_in & {WIDTH{1'bx}});
            end else begin
                rdata_out <= mem[raddr_in];
            end
        end else begin
            rdata_out <= {WIDTH{1'bx}};
        end
    end

endmodule
