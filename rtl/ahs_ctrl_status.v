// ============================================================================
// ahs_ctrl_status.v : APB4 registers, statistics and bridge
// ============================================================================
module ahs_ctrl_status #(
    parameter LINKS   = 12,
    parameter BANKS   = 4,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   xing_hold,
    input  wire                   xing_clear,
    input  wire                   link_in_reset,

    // APB4 slave
    input  wire                   apb_psel,
    input  wire                   apb_penable,
    input  wire                   apb_pwrite,
    input  wire [11:0]            apb_paddr,
    input  wire [31:0]            apb_pwdata,
    input  wire [3:0]             apb_pstrb,
    input  wire [2:0]             apb_pprot,
    output wire [31:0]            apb_prdata,
    output wire                   apb_pready,
    output wire                   apb_pslverr,

    // sort-domain configuration
    output wire [9:0]             cfg_lateness,
    output wire [6:0]             cfg_quota,
    output wire [LINKS*272-1:0]   cfg_mask,
    output wire [LINKS*16-1:0]    cfg_col_range,
    output wire [LINKS*16-1:0]    cfg_row_range,

    // sort-domain status
    input  wire                   running,
    input  wire                   time_valid,
    input  wire                   barrier_busy,
    input  wire                   flushing,
    input  wire [29:0]            close_seq,
    input  wire [29:0]            read_seq,
    input  wire [7:0]             epoch,

    // sort-domain statistics events
    input  wire [LINKS-1:0]       ev_masked,
    input  wire [LINKS-1:0]       ev_range,
    input  wire [LINKS-1:0]       ev_late_ext,
    input  wire [LINKS-1:0]       ev_late_rtr,
    input  wire [LINKS-1:0]       ev_early,
    input  wire [LINKS-1:0]       ev_quota,
    input  wire [LINKS-1:0]       ev_overflow,
    input  wire [LINKS-1:0]       ev_stored,

    // bridge to the link domain (request held stable until acknowledged)
    output wire                   br_req_toggle,
    output wire                   br_write,
    output wire [11:0]            br_addr,
    output wire [31:0]            br_wdata,
    output wire [3:0]             br_strb,
    input  wire                   br_ack_toggle,
    input  wire [31:0]            br_rdata,
    input  wire                   br_err
);
endmodule
