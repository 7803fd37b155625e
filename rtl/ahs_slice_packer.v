// ============================================================================
// ahs_slice_packer.v : lane merge and slice framing
// ============================================================================
module ahs_slice_packer #(
    parameter LINKS = 12,
    parameter BANKS = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,

    // slice descriptors
    input  wire                   desc_valid,
    input  wire [29:0]            desc_seq,
    input  wire [29:0]            desc_bucket,
    input  wire [7:0]             desc_epoch,
    input  wire [31:0]            desc_skipped,
    input  wire [BANKS*7-1:0]     desc_count,
    input  wire                   desc_lost,
    output wire                   desc_ready,

    // lane FIFOs of the stores
    input  wire [BANKS-1:0]       lane_valid,
    input  wire [BANKS*27-1:0]    lane_entry,
    output wire [BANKS-1:0]       lane_ready,

    // sort-domain drops for the trailer
    input  wire [LINKS-1:0]       ev_masked,
    input  wire [LINKS-1:0]       ev_range,
    input  wire [LINKS-1:0]       ev_late_ext,
    input  wire [LINKS-1:0]       ev_late_rtr,
    input  wire [LINKS-1:0]       ev_early,
    input  wire [LINKS-1:0]       ev_quota,
    input  wire [LINKS-1:0]       ev_overflow,

    // output stream
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire [255:0]           m_axis_tdata,
    output wire [31:0]            m_axis_tkeep,
    output wire                   m_axis_tlast,
    output wire [1:0]             m_axis_tuser
);
endmodule
