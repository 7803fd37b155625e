// ============================================================================
// ahs_hit_filter.v : hot-pixel mask and range checks
// ============================================================================
module ahs_hit_filter (
    input wire clk,
    input wire rst_n,

    input  wire        in_valid,
    input  wire [34:0] in_data,
    output wire        in_ready,

    output wire        out_valid,
    output wire [34:0] out_data,
    input  wire        out_ready,

    input wire [16*17-1:0] cfg_mask,
    input wire [     15:0] cfg_col_range,
    input wire [     15:0] cfg_row_range,
    input wire             link_reset,

    output wire ev_masked,
    output wire ev_range
);

    // The shared include holds more names than this unit uses.
    /* verilator lint_off UNUSEDPARAM */
    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // verilog_format: off
    localparam MASK_ENTRIES   = 16;
    localparam MASK_ENTRY_W   = 17;
    localparam MASK_VALID_BIT = 16;
    localparam MASK_COL_LSB   = 8;
    localparam MASK_ROW_LSB   = 0;
    localparam RANGE_MAX_LSB  = 8;
    localparam RANGE_MIN_LSB  = 0;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Checks on the input entry
    // ------------------------------------------------------------------------
    // verilog_format: off
    wire                 in_marker = in_data[AHS_FIFO_MARK_BIT];
    wire [AHS_COL_W-1:0] in_col    = in_data[AHS_RAW_COL_LSB+:AHS_COL_W];
    wire [AHS_ROW_W-1:0] in_row    = in_data[AHS_RAW_ROW_LSB+:AHS_ROW_W];

    wire [AHS_COL_W-1:0] col_min   = cfg_col_range[RANGE_MIN_LSB+:AHS_COL_W];
    wire [AHS_COL_W-1:0] col_max   = cfg_col_range[RANGE_MAX_LSB+:AHS_COL_W];
    wire [AHS_ROW_W-1:0] row_min   = cfg_row_range[RANGE_MIN_LSB+:AHS_ROW_W];
    wire [AHS_ROW_W-1:0] row_max   = cfg_row_range[RANGE_MAX_LSB+:AHS_ROW_W];
    // verilog_format: on

    reg     [MASK_ENTRIES-1:0] mask_hit;
    integer                    entry;

    always @(*) begin
        for (entry = 0; entry < MASK_ENTRIES; entry = entry + 1) begin
            mask_hit[entry] = cfg_mask[entry*MASK_ENTRY_W+MASK_VALID_BIT]
                && (cfg_mask[entry*MASK_ENTRY_W+MASK_COL_LSB+:AHS_COL_W] == in_col)
                && (cfg_mask[entry*MASK_ENTRY_W+MASK_ROW_LSB+:AHS_ROW_W] == in_row);
        end
    end

    wire in_masked = ~in_marker & (|mask_hit);
    wire in_range  = ~in_marker & ~in_masked
        & ((in_col < col_min) | (in_col > col_max) | (in_row < row_min) | (in_row > row_max));

    // ------------------------------------------------------------------------
    // Pipeline register
    // ------------------------------------------------------------------------
    // Nothing is taken from the crossing FIFO while in reset, whose output
    // stays valid until the crossing hold rises. A link-domain reset drops
    // the registered entry along with the FIFO, so no hit can reach a router
    // after the flush that follows that reset has begun.
    reg alive_q;
    reg out_valid_q;
    reg [AHS_FIFO_W-1:0] out_data_q;
    reg ev_masked_q;
    reg ev_range_q;

    wire in_take = in_valid & in_ready;
    wire in_pass = in_take & ~in_masked & ~in_range;

    assign in_ready = alive_q & (~out_valid_q | out_ready);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alive_q     <= 1'b0;
            out_valid_q <= 1'b0;
            ev_masked_q <= 1'b0;
            ev_range_q  <= 1'b0;
        end else begin
            alive_q <= 1'b1;
            if (link_reset) begin
                out_valid_q <= 1'b0;
            end else if (in_ready) begin
                out_valid_q <= in_pass;
            end
            ev_masked_q <= in_take & in_masked;
            ev_range_q  <= in_take & in_range;
        end
    end

    always @(posedge clk) begin
        if (in_pass) begin
            out_data_q <= in_data;
        end
    end

    assign out_valid = out_valid_q & ~link_reset;
    assign out_data  = out_data_q;
    assign ev_masked = ev_masked_q;
    assign ev_range  = ev_range_q;

endmodule
