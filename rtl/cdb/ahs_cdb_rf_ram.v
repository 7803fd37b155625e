// ============================================================================
// ahs_cdb_rf_ram.v : one-read one-write register-file RAM wrapper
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

    // read port, data in the cycle after rd_en only
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

    // ------------------------------------------------------------------------
    // Geometry
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam ADDR_W      = $clog2(DEPTH);
    localparam MACRO_DEPTH = 128;
    localparam MACRO_AW    = 7;
    localparam MACRO_WIDTH = 64;
    localparam BANKS       = DEPTH / MACRO_DEPTH;
    localparam BANK_W      = (ADDR_W > MACRO_AW) ? ADDR_W - MACRO_AW : 1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Address split and padding
    // ------------------------------------------------------------------------
    wire [   MACRO_AW-1:0] macro_waddr;
    wire [   MACRO_AW-1:0] macro_raddr;
    wire [     BANK_W-1:0] write_bank;
    wire [     BANK_W-1:0] read_bank;
    wire [MACRO_WIDTH-1:0] macro_wdata;
    // Pad bits above WIDTH are written as zero and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    wire [MACRO_WIDTH-1:0] macro_rdata [0:BANKS-1];
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [     BANK_W-1:0] read_bank_q;

    assign macro_waddr = wr_addr[MACRO_AW-1:0];
    assign macro_raddr = rd_addr[MACRO_AW-1:0];

    generate
        if (ADDR_W > MACRO_AW) begin : g_banked
            assign write_bank = wr_addr[ADDR_W-1:MACRO_AW];
            assign read_bank  = rd_addr[ADDR_W-1:MACRO_AW];
        end else begin : g_single
            assign write_bank = 1'b0;
            assign read_bank  = 1'b0;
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
            fakeregfile_128x64 u_macro (
                .rdata_out(macro_rdata[bank]),
                .wdata_in (macro_wdata),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .wen_in   (wr_en && (write_bank == bank)),
                .ren_in   (rd_en && (read_bank == bank)),
                .wclk     (clk),
                .rclk     (clk)
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Read mux
    // ------------------------------------------------------------------------
    // Bank of the last read. The macro drives a row for one cycle after its
    // read only, so rd_data is valid in that cycle alone.
    always @(posedge clk) begin
        if (rd_en) begin
            read_bank_q <= read_bank;
        end
    end

    assign rd_data = macro_rdata[read_bank_q][WIDTH-1:0];

endmodule
