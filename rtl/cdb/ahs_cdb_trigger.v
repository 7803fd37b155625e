// ============================================================================
// ahs_cdb_trigger.v : trigger history and decision ring
// ============================================================================
module ahs_cdb_trigger (
    input  wire        clk,
    input  wire        rst_n,
    // trigger pin
    input  wire        trigger,
    // settings
    input  wire        cfg_enable,
    input  wire        cfg_mode,
    input  wire [ 8:0] cfg_latency,
    input  wire [ 5:0] cfg_window,
    input  wire [ 9:0] cfg_decide_age,
    input  wire        settings_clear,
    // time
    input  wire        ts_reset_event,
    input  wire [10:0] tick,
    // head lookup
    input  wire [10:0] look_ts,
    output wire        look_bit,
    // events
    output wire        ev_trigger,
    output wire        ev_trigger_disabled
);

    `include "ahs_cdb_defs.vh"

    // ------------------------------------------------------------------------
    // Local sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam TICK_W     = AHS_CDB_TICK_W;
    localparam RING       = AHS_CDB_RING;
    localparam WINDOW_MAX = AHS_CDB_WINDOW_MAX;
    localparam AGE_W      = AHS_CDB_DECIDE_W;
    // verilog_format: on

    genvar slot;

    // ------------------------------------------------------------------------
    // Trigger history
    // ------------------------------------------------------------------------
    // Bit 0 of the window is the pulse of this clock, bit k the pulse of k
    // clocks ago.
    reg  [WINDOW_MAX-2:0] history_q;
    wire [WINDOW_MAX-1:0] recent;
    wire [WINDOW_MAX-1:0] in_window;
    wire                  selected;
    wire                  clear;

    assign clear  = ts_reset_event || settings_clear;
    assign recent = {history_q, trigger};

    generate
        for (slot = 0; slot < WINDOW_MAX; slot = slot + 1) begin : g_window
            localparam [5:0] SLOT_INDEX = slot;
            assign in_window[slot] = (SLOT_INDEX < cfg_window);
        end
    endgenerate

    assign selected = |(recent & in_window);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            history_q <= {(WINDOW_MAX - 1) {1'b0}};
        end else if (clear) begin
            history_q <= {(WINDOW_MAX - 1) {1'b0}};
        end else begin
            history_q <= recent[WINDOW_MAX-2:0];
        end
    end

    // ------------------------------------------------------------------------
    // Decision ring
    // ------------------------------------------------------------------------
    // The bit of tick - DECIDE_AGE is written in every clock and read from
    // the flops, so it is seen from the next clock on.
    reg  [  RING-1:0] ring_q;
    wire [TICK_W-1:0] write_ts;

    assign write_ts = tick - {{(TICK_W - AGE_W) {1'b0}}, cfg_decide_age};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ring_q <= {RING{1'b0}};
        end else if (clear) begin
            ring_q <= {RING{1'b0}};
        end else begin
            ring_q[write_ts] <= selected;
        end
    end

    assign look_bit = ring_q[look_ts];

    // ------------------------------------------------------------------------
    // Events
    // ------------------------------------------------------------------------
    reg ev_trigger_q;
    reg ev_trigger_disabled_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_trigger_q          <= 1'b0;
            ev_trigger_disabled_q <= 1'b0;
        end else begin
            ev_trigger_q          <= trigger;
            ev_trigger_disabled_q <= trigger && !cfg_enable;
        end
    end

    assign ev_trigger          = ev_trigger_q;
    assign ev_trigger_disabled = ev_trigger_disabled_q;

    // The ring records in both modes, and LATENCY acts only through
    // DECIDE_AGE.
    wire unused_settings = &{1'b0, cfg_mode, cfg_latency};

endmodule
