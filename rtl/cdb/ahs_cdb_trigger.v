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

    assign look_bit            = 1'b0;
    assign ev_trigger          = 1'b0;
    assign ev_trigger_disabled = 1'b0;

    // Inputs are read once the body is in
    wire unused_inputs = &{
        1'b0,
        clk,
        rst_n,
        trigger,
        cfg_enable,
        cfg_mode,
        cfg_latency,
        cfg_window,
        cfg_decide_age,
        settings_clear,
        ts_reset_event,
        tick,
        look_ts
    };

endmodule
