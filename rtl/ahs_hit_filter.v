// ============================================================================
// ahs_hit_filter.v : hot-pixel mask and range checks
// ============================================================================
module ahs_hit_filter (
    input  wire                   clk,
    input  wire                   rst_n,

    input  wire                   in_valid,
    input  wire [34:0]            in_data,
    output wire                   in_ready,

    output wire                   out_valid,
    output wire [34:0]            out_data,
    input  wire                   out_ready,

    input  wire [16*17-1:0]       cfg_mask,
    input  wire [15:0]            cfg_col_range,
    input  wire [15:0]            cfg_row_range,

    output wire                   ev_masked,
    output wire                   ev_range
);
endmodule
