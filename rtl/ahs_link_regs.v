// ============================================================================
// ahs_link_regs.v : link-domain registers and statistics
// ============================================================================
module ahs_link_regs #(
    parameter LINKS = 12
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   xing_hold,
    input  wire                   xing_clear,

    // bridge from the sort domain
    input  wire                   br_req_toggle,
    input  wire                   br_write,
    input  wire [11:0]            br_addr,
    input  wire [31:0]            br_wdata,
    input  wire [3:0]             br_strb,
    output wire                   br_ack_toggle,
    output wire [31:0]            br_rdata,
    output wire                   br_err,

    // receiver configuration
    output wire [LINKS-1:0]       cfg_enable,
    output wire [2:0]             cfg_lock_frames,
    output wire [2:0]             cfg_unlock_frames,
    output wire [3:0]             cfg_sym_run,
    output wire [LINKS-1:0]       cfg_epoch_load,
    output wire [LINKS-1:0]       cfg_epoch_value,

    // receiver and run status
    input  wire [LINKS*2-1:0]     lock_state,
    input  wire [LINKS-1:0]       epoch_expect,
    input  wire [LINKS-1:0]       epoch_seen,
    input  wire                   run_active,
    input  wire                   rx_run_active,
    input  wire                   cmd_pending,
    input  wire                   illegal_cmd,
    input  wire [31:0]            tick,
    input  wire [31:0]            offset,

    // receiver statistics events
    input  wire [LINKS-1:0]       ev_frame_valid,
    input  wire [LINKS*3-1:0]     ev_frame_outcome,
    input  wire [LINKS*5-1:0]     ev_frame_hits,
    input  wire [LINKS-1:0]       ev_symbol_err,
    input  wire [LINKS-1:0]       ev_crc_frame,
    input  wire [LINKS-1:0]       ev_jump,
    input  wire [LINKS-1:0]       ev_lock_loss
);
endmodule
