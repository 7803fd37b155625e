// ============================================================================
// ahs_run_ctrl.v : run-control port, tick counter and offset
// ============================================================================
module ahs_run_ctrl (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   xing_hold,
    input  wire                   xing_clear,

    // run-control port
    input  wire                   cmd_valid,
    output wire                   cmd_ready,
    input  wire [1:0]             cmd,
    output wire                   run_active,

    // free-running tick counter and offset
    output wire [31:0]            tick,
    output wire [31:0]            tick_gray,
    output wire [31:0]            offset,

    // to the receivers
    output wire                   rx_run_active,
    output wire                   rx_cmd_req,
    output wire [1:0]             rx_cmd,
    output wire [31:0]            rx_offset,

    // barrier completion from the sort domain (toggle)
    input  wire                   barrier_toggle,

    // status
    output wire                   cmd_pending,
    output wire                   illegal_cmd
);
endmodule
