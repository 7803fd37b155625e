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
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

    // ------------------------------------------------------------------------
    // Geometry
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam ADDR_W      = $clog2(DEPTH);
    localparam FLOP_BITS   = 4096;
    localparam MACRO_DEPTH = 2048;
    localparam MACRO_AW    = 11;
    localparam MACRO_WIDTH = 39;
    localparam ROWS        = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam COLS        = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam PAD_W       = COLS * MACRO_WIDTH;
    localparam SEL_W       = (ADDR_W > MACRO_AW) ? ADDR_W - MACRO_AW : 1;
    // verilog_format: on

    genvar row;
    genvar col;

    generate
        if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

            // ----------------------------------------------------------------
            // Flop array
            // ----------------------------------------------------------------
            reg [WIDTH-1:0] mem     [0:DEPTH-1];
            reg [WIDTH-1:0] rdata_q;

            always @(posedge clk) begin
                if (en && we) begin
                    mem[addr] <= wdata;
                end
            end

            always @(posedge clk) begin
                if (en && !we) begin
                    rdata_q <= mem[addr];
                end
            end

            assign rdata = rdata_q;

        end else begin : g_macros

            // ----------------------------------------------------------------
            // Macro tiles
            // ----------------------------------------------------------------
            wire    [  MACRO_AW-1:0] macro_addr;
            wire    [     PAD_W-1:0] macro_wdata;
            // Pad bits of the last macro column are written as zero and
            // never read back.
            /* verilator lint_off UNUSEDSIGNAL */
            wire    [ROWS*PAD_W-1:0] macro_rdata;
            /* verilator lint_on UNUSEDSIGNAL */
            wire    [      ROWS-1:0] row_hit;
            wire    [     SEL_W-1:0] row_select;
            reg     [     SEL_W-1:0] read_row_q;
            reg     [     WIDTH-1:0] rdata_mux;
            integer                  r;

            genvar pos;

            // Zero padding of address and data
            for (pos = 0; pos < MACRO_AW; pos = pos + 1) begin : g_addr_bit
                if (pos < ADDR_W) begin : g_used
                    assign macro_addr[pos] = addr[pos];
                end else begin : g_pad
                    assign macro_addr[pos] = 1'b0;
                end
            end

            for (pos = 0; pos < PAD_W; pos = pos + 1) begin : g_data_bit
                if (pos < WIDTH) begin : g_used
                    assign macro_wdata[pos] = wdata[pos];
                end else begin : g_pad
                    assign macro_wdata[pos] = 1'b0;
                end
            end

            if (ADDR_W > MACRO_AW) begin : g_deep
                assign row_select = addr[ADDR_W-1:MACRO_AW];
            end else begin : g_shallow
                assign row_select = {SEL_W{1'b0}};
            end

            for (row = 0; row < ROWS; row = row + 1) begin : g_row
                assign row_hit[row] = (row_select == row);

                for (col = 0; col < COLS; col = col + 1) begin : g_col
                    fakeram7_2048x39 u_macro (
                        .clk    (clk),
                        .ce_in  (en && row_hit[row]),
                        .we_in  (we),
                        .addr_in(macro_addr),
                        .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                        .rd_out (macro_rdata[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH])
                    );
                end
            end

            // Row select of the last read. The macro drives rd_out for one
            // cycle after a read only, so rdata is valid in that cycle alone.
            always @(posedge clk) begin
                if (en && !we) begin
                    read_row_q <= row_select;
                end
            end

            always @(*) begin
                rdata_mux = {WIDTH{1'b0}};
                for (r = 0; r < ROWS; r = r + 1) begin
                    if (read_row_q == r[SEL_W-1:0]) begin
                        rdata_mux = macro_rdata[r*PAD_W+:WIDTH];
                    end
                end
            end

            assign rdata = rdata_mux;

        end
    endgenerate

endmodule
