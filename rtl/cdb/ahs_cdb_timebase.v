// ============================================================================
// ahs_cdb_timebase.v : hit buffer tick, epoch bit and timestamp bus
// ============================================================================
module ahs_cdb_timebase (
    input wire clk,
    input wire rst_n,

    input wire ts_reset,

    output wire [10:0] tick,
    output wire        epoch,
    output wire [16:0] now,
    output wire        ts_reset_event,
    output wire [11:0] ts_gray
);

    `include "ahs_cdb_defs.vh"

    localparam TICK_W = AHS_CDB_TICK_W;
    localparam TIME_W = AHS_CDB_TIME_W;
    localparam TS_W = AHS_CDB_TS_W;

    // ------------------------------------------------------------------------
    // Next tick and epoch
    // ------------------------------------------------------------------------
    reg  [TICK_W-1:0] tick_q;
    reg               epoch_q;
    reg  [TIME_W-1:0] now_q;
    reg               event_q;
    reg  [  TS_W-1:0] gray_q;
    wire [TICK_W-1:0] tick_next;
    wire              epoch_next;

    assign tick_next  = ts_reset ? {TICK_W{1'b0}} : tick_q + 1'b1;
    assign epoch_next = epoch_q ^ ts_reset;

    // ------------------------------------------------------------------------
    // Counters and bus
    // ------------------------------------------------------------------------
    // The bus is loaded from the next values, so a pixel sees the tick and
    // epoch bit of the same clock.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tick_q  <= {TICK_W{1'b0}};
            epoch_q <= 1'b0;
            now_q   <= {TIME_W{1'b0}};
            event_q <= 1'b0;
            gray_q  <= {TS_W{1'b0}};
        end else begin
            tick_q  <= tick_next;
            epoch_q <= epoch_next;
            now_q   <= now_q + 1'b1;
            event_q <= ts_reset;
            gray_q  <= {epoch_next, tick_next ^ (tick_next >> 1)};
        end
    end

    assign tick           = tick_q;
    assign epoch          = epoch_q;
    assign now            = now_q;
    assign ts_reset_event = event_q;
    assign ts_gray        = gray_q;

endmodule
