// ============================================================================
// ahs_link_rx.v : link receiver, lock and frame parse
// ============================================================================
module ahs_link_rx #(
    parameter LINK_ID = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,

    // PHY parallel interface
    input  wire [7:0]             phy_data,
    input  wire                   phy_k,
    input  wire                   phy_code_err,
    input  wire                   phy_disp_err,

    // configuration
    input  wire                   cfg_enable,
    input  wire [2:0]             cfg_lock_frames,
    input  wire [2:0]             cfg_unlock_frames,
    input  wire [3:0]             cfg_sym_run,
    input  wire                   cfg_epoch_load,
    input  wire                   cfg_epoch_value,

    // run control
    input  wire                   run_active,
    input  wire                   run_cmd_req,
    input  wire [1:0]             run_cmd,
    input  wire [31:0]            run_offset,

    // crossing FIFO write side
    output wire                   fifo_push,
    output wire [34:0]            fifo_data,
    output wire                   fifo_commit,
    output wire                   fifo_rollback,
    input  wire                   fifo_full,
    input  wire                   fifo_hold,

    // status
    output wire [1:0]             lock_state,
    output wire                   epoch_expect,
    output wire                   epoch_seen,

    // statistics events
    output wire                   ev_frame_valid,
    output wire [2:0]             ev_frame_outcome,
    output wire [4:0]             ev_frame_hits,
    output wire                   ev_symbol_err,
    output wire                   ev_crc_frame,
    output wire                   ev_jump,
    output wire                   ev_lock_loss
);
endmodule
