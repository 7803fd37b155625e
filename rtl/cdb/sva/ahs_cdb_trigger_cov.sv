// ============================================================================
// ahs_cdb_trigger_cov.sv : trigger and decision ring cover points
// ============================================================================
module ahs_cdb_trigger_cov #(
    parameter RING       = 2048,
    parameter WINDOW_MAX = 32
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  trigger,
    input wire                  cfg_enable,
    input wire [           5:0] cfg_window,
    input wire                  settings_clear,
    input wire                  ts_reset_event,
    input wire [WINDOW_MAX-1:0] recent,
    input wire [WINDOW_MAX-1:0] in_window,
    input wire [      RING-1:0] ring
);

    // Triggers of the window other than this clock's
    wire earlier = |(recent[WINDOW_MAX-1:1] & in_window[WINDOW_MAX-1:1]);

    // verilog_format: off
    c_window_overlap :
    cover property (@(posedge clk) disable iff (!rst_n) trigger && earlier);

    c_widest_window :
    cover property (@(posedge clk) disable iff (!rst_n) trigger && cfg_window == 6'd32);

    c_trigger_disabled :
    cover property (@(posedge clk) disable iff (!rst_n) trigger && !cfg_enable);

    c_trigger_at_ts_reset :
    cover property (@(posedge clk) disable iff (!rst_n) trigger && ts_reset_event);

    c_trigger_at_settings_clear :
    cover property (@(posedge clk) disable iff (!rst_n) trigger && settings_clear);

    c_ts_reset_clears_bits :
    cover property (@(posedge clk) disable iff (!rst_n) ts_reset_event && ring != '0);

    c_settings_clear_clears_bits :
    cover property (@(posedge clk) disable iff (!rst_n) settings_clear && ring != '0);

    c_enable_change_keeps_bits :
    cover property (@(posedge clk) disable iff (!rst_n) $changed(cfg_enable) && ring != '0);
    // verilog_format: on

endmodule

bind ahs_cdb_trigger ahs_cdb_trigger_cov #(
    .RING      (RING),
    .WINDOW_MAX(WINDOW_MAX)
) u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .trigger       (trigger),
    .cfg_enable    (cfg_enable),
    .cfg_window    (cfg_window),
    .settings_clear(settings_clear),
    .ts_reset_event(ts_reset_event),
    .recent        (recent),
    .in_window     (in_window),
    .ring          (ring_q)
);
