// ============================================================================
// ahs_cdb_rf_ram.v : two-read one-write register-file RAM wrapper
// ============================================================================
module ahs_cdb_rf_ram #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64
) (
    input wire clk,

    // write port
    input wire                     wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [        WIDTH-1:0] wr_data,

    // read ports of rows of opposite address parity, data in the cycle
    // after the read only
    input  wire                     rd_en_a,
    input  wire [$clog2(DEPTH)-1:0] rd_addr_a,
    output wire [        WIDTH-1:0] rd_data_a,
    input  wire                     rd_en_b,
    input  wire [$clog2(DEPTH)-1:0] rd_addr_b,
    output wire [        WIDTH-1:0] rd_data_b
);

    // ------------------------------------------------------------------------
    // Geometry
    // ------------------------------------------------------------------------
    // Rows alternate between even and odd macros by address bit 0, so two
    // consecutive rows can be read in one clock.
    // verilog_format: off
    localparam ADDR_W      = $clog2(DEPTH);
    localparam MACRO_DEPTH = 128;
    localparam MACRO_AW    = 7;
    localparam MACRO_WIDTH = 64;
    localparam BANKS       = DEPTH / MACRO_DEPTH;
    localparam BANK_W      = ADDR_W - MACRO_AW;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Address split and padding
    // ------------------------------------------------------------------------
    wire [   MACRO_AW-1:0] macro_waddr = wr_addr[MACRO_AW:1];
    wire [   MACRO_AW-1:0] row_a = rd_addr_a[MACRO_AW:1];
    wire [   MACRO_AW-1:0] row_b = rd_addr_b[MACRO_AW:1];
    wire [     BANK_W-1:0] write_bank;
    wire [     BANK_W-1:0] bank_a;
    wire [     BANK_W-1:0] bank_b;
    wire [MACRO_WIDTH-1:0] macro_wdata;
    // Pad bits above WIDTH are written as zero and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    wire [MACRO_WIDTH-1:0] macro_rdata                       [0:BANKS-1];
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [     BANK_W-1:0] bank_a_q;
    reg  [     BANK_W-1:0] bank_b_q;

    generate
        if (BANK_W > 1) begin : g_deep
            assign write_bank = {wr_addr[ADDR_W-1:MACRO_AW+1], wr_addr[0]};
            assign bank_a     = {rd_addr_a[ADDR_W-1:MACRO_AW+1], rd_addr_a[0]};
            assign bank_b     = {rd_addr_b[ADDR_W-1:MACRO_AW+1], rd_addr_b[0]};
        end else begin : g_pair
            assign write_bank = wr_addr[0];
            assign bank_a     = rd_addr_a[0];
            assign bank_b     = rd_addr_b[0];
        end

        if (WIDTH < MACRO_WIDTH) begin : g_pad
            assign macro_wdata = {{(MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
        end else begin : g_full
            assign macro_wdata = wr_data;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Macro banks
    // ------------------------------------------------------------------------
    genvar bank;

    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
            wire read_a = rd_en_a && (bank_a == bank);
            wire read_b = rd_en_b && (bank_b == bank);

            fakeregfile_128x64 u_macro (
                .rdata_out(macro_rdata[bank]),
                .wdata_in (macro_wdata),
                .raddr_in (read_a ? row_a : row_b),
                .waddr_in (macro_waddr),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .wen_in   (wr_en && (write_bank == bank)),
                .ren_in   (read_a || read_b),
                .wclk     (clk),
                .rclk     (clk)
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Read muxes
    // ------------------------------------------------------------------------
    // Banks of the last reads. The macro drives a row for one cycle after
    // its read only, so read data is valid in that cycle alone.
    always @(posedge clk) begin
        if (rd_en_a) begin
            bank_a_q <= bank_a;
        end
        if (rd_en_b) begin
            bank_b_q <= bank_b;
        end
    end

    assign rd_data_a = macro_rdata[bank_a_q][WIDTH-1:0];
    assign rd_data_b = macro_rdata[bank_b_q][WIDTH-1:0];

endmodule
