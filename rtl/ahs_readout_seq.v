// ============================================================================
// ahs_readout_seq.v : bucket close, barriers and read scheduling
// ============================================================================
module ahs_readout_seq #(
    parameter LINKS   = 12,
    parameter BANKS   = 4,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   xing_clear,

    // time base
    input  wire [31:0]            tick,
    input  wire                   tick_valid,
    input  wire                   tick_jump,
    input  wire                   link_in_reset,
    input  wire [9:0]             cfg_lateness,

    // time and window to the extenders
    output wire [31:0]            ref_time,
    output wire                   time_valid,
    output wire [29:0]            seq_base,
    output wire [29:0]            close_seq,
    output wire [29:0]            read_seq,
    output wire [29:0]            window_end,

    // run markers
    input  wire [LINKS-1:0]       mk_valid,
    input  wire [LINKS*2-1:0]     mk_cmd,
    input  wire [LINKS*32-1:0]    mk_offset,
    output wire                   mk_release,
    output wire                   barrier_toggle,

    // tokens to the routers
    output wire                   tok_valid,
    output wire [1:0]             tok_kind,
    output wire [29:0]            tok_seq,
    input  wire [BANKS-1:0]       tok_ready,

    // store results
    input  wire [BANKS-1:0]       close_valid,
    input  wire [BANKS*30-1:0]    close_seq_in,
    input  wire [BANKS-1:0]       probe_valid,
    input  wire [BANKS-1:0]       newest_valid,
    input  wire [BANKS*30-1:0]    newest_seq,
    input  wire [BANKS-1:0]       occupied,

    // read commands
    output wire                   rd_cmd_valid,
    output wire [29:0]            rd_cmd_seq,
    input  wire [BANKS-1:0]       rd_cmd_ready,
    input  wire [BANKS-1:0]       rd_count_valid,
    input  wire [BANKS*7-1:0]     rd_count,
    input  wire [BANKS-1:0]       rd_lost,
    input  wire [BANKS-1:0]       rd_done,

    // slice descriptors to the packer
    output wire                   desc_valid,
    output wire [29:0]            desc_seq,
    output wire [29:0]            desc_bucket,
    output wire [7:0]             desc_epoch,
    output wire [31:0]            desc_skipped,
    output wire [BANKS*7-1:0]     desc_count,
    output wire                   desc_lost,
    input  wire                   desc_ready,

    // status
    output wire                   running,
    output wire                   flushing,
    output wire                   barrier_busy,
    output wire [7:0]             epoch
);
endmodule
