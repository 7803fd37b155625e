// ============================================================================
// ahs_bank_router.v : bank arbitration, late recheck and quota
// ============================================================================
module ahs_bank_router #(
    parameter BANK_ID = 0,
    parameter LANES   = 3,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,

    // extended hits of this bank's links, lane i is link i*BANKS+BANK_ID
    input  wire [LANES-1:0]       in_valid,
    input  wire [LANES*30-1:0]    in_seq,
    input  wire [LANES*27-1:0]    in_entry,
    output wire [LANES-1:0]       in_ready,

    // sequencer tokens, taken in the cycle tok_valid is high
    input  wire                   tok_valid,
    input  wire [1:0]             tok_kind,
    input  wire [29:0]            tok_seq,
    output wire                   tok_ready,

    input  wire [6:0]             cfg_quota,

    // ordered stream to the bucket store
    output wire                   st_valid,
    output wire [1:0]             st_op,
    output wire [29:0]            st_seq,
    output wire [26:0]            st_entry,
    input  wire                   st_ready,

    output wire [LANES-1:0]       ev_late,
    output wire [LANES-1:0]       ev_quota
);
endmodule
