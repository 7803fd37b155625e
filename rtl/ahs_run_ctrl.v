// ============================================================================
// ahs_run_ctrl.v : run-control port, tick counter and offset
// ============================================================================
module ahs_run_ctrl (
    input wire clk,
    input wire rst_n,
    input wire xing_hold,
    input wire xing_clear,

    // run-control port
    input  wire       cmd_valid,
    output wire       cmd_ready,
    input  wire [1:0] cmd,
    output wire       run_active,

    // free-running tick counter and offset
    output wire [31:0] tick,
    output wire [31:0] tick_gray,
    output wire [31:0] offset,

    // to the receivers
    output wire        rx_run_active,
    output wire        rx_cmd_req,
    output wire [ 1:0] rx_cmd,
    output wire [31:0] rx_offset,

    // barrier completion from the sort domain (toggle)
    input wire barrier_toggle,

    // status
    output wire cmd_pending,
    output wire illegal_cmd
);

    // The shared include holds more names than this unit uses.
    /* verilator lint_off UNUSEDPARAM */
    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // ------------------------------------------------------------------------
    // Tick counter and gray copy
    // ------------------------------------------------------------------------
    reg  [AHS_TIME_W-1:0] tick_q;
    reg  [AHS_TIME_W-1:0] tick_gray_q;
    wire [AHS_TIME_W-1:0] tick_next;

    assign tick_next = tick_q + 1'b1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tick_q <= {AHS_TIME_W{1'b0}};
        end else begin
            tick_q <= tick_next;
        end
    end

    // The gray copy is crossing state and has no reset. It follows the
    // counter on every edge, also through a hold, so the sort side never
    // sees more than one bit change per link clock outside a link reset.
    // During a link reset it holds gray(1), the next value F takes.
    always @(posedge clk) begin
        tick_gray_q <= tick_next ^ (tick_next >> 1);
    end

    // ------------------------------------------------------------------------
    // Barrier completion and hold tracking
    // ------------------------------------------------------------------------
    wire barrier_sync;
    reg  barrier_prev_q;

    // Crossing state: cleared by xing_clear only, because a local reset of
    // the synchronizer could fake an edge of the toggle.
    ahs_sync_bit #(
        .WIDTH(1)
    ) u_barrier_sync (
        .clk  (clk),
        .rst_n(1'b1),
        .clear(xing_clear),
        .d    (barrier_toggle),
        .q    (barrier_sync)
    );

    always @(posedge clk) begin
        if (xing_clear) begin
            barrier_prev_q <= 1'b0;
        end else begin
            barrier_prev_q <= barrier_sync;
        end
    end

    reg alive_q;
    reg hold_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alive_q <= 1'b0;
            hold_q  <= 1'b1;
        end else begin
            alive_q <= 1'b1;
            hold_q  <= xing_hold;
        end
    end

    // ------------------------------------------------------------------------
    // Command decode
    // ------------------------------------------------------------------------
    reg                  running_q;
    reg                  pending_q;
    reg  [AHS_CMD_W-1:0] pending_cmd_q;

    // Ready also stays low in the cycle after a hold ends, which is
    // reserved for the resynchronizing RUN_START.
    wire                 ready;
    wire                 accept;

    assign ready  = alive_q & ~pending_q & ~xing_hold & ~hold_q;
    assign accept = cmd_valid & ready;

    wire is_start;
    wire is_ts_reset;
    wire is_drain;

    assign is_start    = (cmd == AHS_CMD_RUN_START);
    assign is_ts_reset = (cmd == AHS_CMD_TS_RESET);
    assign is_drain    = (cmd == AHS_CMD_DRAIN);

    wire legal;
    wire illegal;

    assign legal   = accept & ((is_start & ~running_q) | is_ts_reset | (is_drain & running_q));
    assign illegal = accept & ((is_start & running_q) | (is_drain & ~running_q));

    wire barrier_done;
    wire resync;

    assign barrier_done = pending_q & ~xing_hold & (barrier_sync ^ barrier_prev_q);
    assign resync       = hold_q & ~xing_hold & running_q;

    // ------------------------------------------------------------------------
    // Run state, offset and receiver request
    // ------------------------------------------------------------------------
    reg [AHS_TIME_W-1:0] offset_q;
    reg                  rx_request_q;
    reg [ AHS_CMD_W-1:0] rx_cmd_q;
    reg [AHS_TIME_W-1:0] rx_offset_q;
    reg                  rx_run_q;
    reg                  illegal_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running_q     <= 1'b0;
            pending_q     <= 1'b0;
            pending_cmd_q <= AHS_CMD_NONE;
            offset_q      <= {AHS_TIME_W{1'b0}};
            rx_request_q  <= 1'b0;
            rx_cmd_q      <= AHS_CMD_NONE;
            rx_offset_q   <= {AHS_TIME_W{1'b0}};
            rx_run_q      <= 1'b0;
            illegal_q     <= 1'b0;
        end else begin
            rx_request_q <= 1'b0;
            illegal_q    <= illegal;

            if (xing_hold) begin
                // sort-domain reset cancels the pending command
                pending_q <= 1'b0;
                if (pending_q && (pending_cmd_q == AHS_CMD_DRAIN)) begin
                    running_q <= 1'b0;
                end
            end else if (resync) begin
                pending_q     <= 1'b1;
                pending_cmd_q <= AHS_CMD_RUN_START;
                rx_request_q  <= 1'b1;
                rx_cmd_q      <= AHS_CMD_RUN_START;
                rx_offset_q   <= offset_q;
            end else if (legal) begin
                pending_q     <= 1'b1;
                pending_cmd_q <= cmd;
                rx_request_q  <= 1'b1;
                rx_cmd_q      <= cmd;
                rx_offset_q   <= offset_q;
                if (is_start) begin
                    running_q <= 1'b1;
                    rx_run_q  <= 1'b1;
                end
                if (is_ts_reset) begin
                    offset_q    <= tick_next;
                    rx_offset_q <= tick_next;
                end
                if (is_drain) begin
                    rx_run_q <= 1'b0;
                end
            end else if (barrier_done) begin
                pending_q <= 1'b0;
                if (pending_cmd_q == AHS_CMD_DRAIN) begin
                    running_q <= 1'b0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign cmd_ready     = ready;
    assign run_active    = running_q;
    assign tick          = tick_q;
    assign tick_gray     = tick_gray_q;
    assign offset        = offset_q;
    assign rx_run_active = rx_run_q;
    assign rx_cmd_req    = rx_request_q;
    assign rx_cmd        = rx_cmd_q;
    assign rx_offset     = rx_offset_q;
    assign cmd_pending   = pending_q;
    assign illegal_cmd   = illegal_q;

endmodule
