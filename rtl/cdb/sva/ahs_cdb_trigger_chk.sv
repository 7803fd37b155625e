// ============================================================================
// ahs_cdb_trigger_chk.sv : trigger history and decision ring assertions
// ============================================================================
module ahs_cdb_trigger_chk #(
    parameter RING       = 2048,
    parameter WINDOW_MAX = 32
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  trigger,
    input wire                  cfg_enable,
    input wire [           8:0] cfg_latency,
    input wire [           5:0] cfg_window,
    input wire [           9:0] cfg_decide_age,
    input wire                  settings_clear,
    input wire                  ts_reset_event,
    input wire [          10:0] tick,
    input wire [          10:0] look_ts,
    input wire                  look_bit,
    input wire                  ev_trigger,
    input wire                  ev_trigger_disabled,
    input wire [WINDOW_MAX-2:0] history,
    input wire [      RING-1:0] ring,
    input wire [          10:0] write_ts,
    input wire                  selected
);

    // verilog_format: off
    localparam TICK_W  = 11;
    localparam SINCE_W = 7;

    localparam [SINCE_W-1:0] SINCE_NONE = {SINCE_W{1'b1}};
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    reg  armed_q;
    reg  active_q;
    wire checking;

    initial begin
        armed_q = 1'b0;
    end

    always @(posedge clk) begin
        armed_q <= 1'b1;
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            active_q <= 1'b0;
        end else begin
            active_q <= 1'b1;
        end
    end

    assign checking = armed_q && active_q;

    wire clear = ts_reset_event || settings_clear;

    // Clocks since the last trigger pulse before this clock, saturating,
    // none after a reset or a clear
    reg [SINCE_W-1:0] since_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            since_q <= SINCE_NONE;
        end else if (clear) begin
            since_q <= SINCE_NONE;
        end else if (trigger) begin
            since_q <= {{(SINCE_W - 1) {1'b0}}, 1'b1};
        end else if (since_q != SINCE_NONE) begin
            since_q <= since_q + 1'b1;
        end
    end

    // A trigger of this clock or of the WINDOW - 1 clocks before selects the
    // tick being written
    wire expected_bit = trigger || ((since_q != SINCE_NONE) && (since_q < {1'b0, cfg_window}));

    // Entries written since the last clear
    reg [RING-1:0] written_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            written_q <= '0;
        end else if (clear) begin
            written_q <= '0;
        end else begin
            written_q[write_ts] <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------
    // DECIDE_AGE is a register behind LATENCY and WINDOW and may follow
    // them one clock late
    a_decide_age :
    assert property (@(posedge clk) disable iff (!checking) $stable(
        cfg_latency
    ) && $stable(
        cfg_window
    ) |-> {1'b0, cfg_decide_age} == {2'b00, cfg_latency} + {5'd0, cfg_window} - 11'd1)
    else $error("DECIDE_AGE is not LATENCY + WINDOW - 1");

    a_window_range :
    assert property (@(posedge clk) disable iff (!checking) cfg_window >= 6'd1 && cfg_window <= 6'd32)
    else $error("WINDOW out of range");

    // ------------------------------------------------------------------------
    // Ring write and clear
    // ------------------------------------------------------------------------
    a_write_index :
    assert property (@(posedge clk) disable iff (!checking)
        write_ts == tick - {1'b0, cfg_decide_age})
    else $error("ring written at other than tick - DECIDE_AGE");

    a_window_bit :
    assert property (@(posedge clk) disable iff (!checking) selected == expected_bit)
    else $error("window bit differs from the triggers of the last WINDOW clocks");

    a_written :
    assert property (@(posedge clk) disable iff (!checking) !clear |=> ring[$past(
        write_ts
    )] == $past(
        selected
    ))
    else $error("ring entry not written");

    a_only_one_entry :
    assert property (@(posedge clk) disable iff (!checking) !clear |=> ((ring ^ $past(
        ring
    )) & ~(RING'(1) << $past(
        write_ts
    ))) == '0)
    else $error("ring entry other than the write index changed");

    a_cleared :
    assert property (@(posedge clk) disable iff (!checking) clear |=> ring == '0 && history == '0)
    else $error("ring or history not cleared");

    // A reset already low at the start of a run has no falling edge, so its
    // flops clear at the first clock edge and are checked from the second
    reg in_reset_q;

    initial begin
        in_reset_q = 1'b0;
    end

    always @(posedge clk) begin
        in_reset_q <= !rst_n;
    end

    a_cleared_at_reset :
    assert property (@(posedge clk) disable iff (!armed_q) !rst_n && in_reset_q |-> ring == '0 && history == '0)
    else $error("ring or history not cleared at reset");

    // ------------------------------------------------------------------------
    // Lookup
    // ------------------------------------------------------------------------
    a_lookup :
    assert property (@(posedge clk) disable iff (!checking) look_bit == ring[look_ts])
    else $error("lookup differs from the ring");

    // An entry not written since the last clear reads zero
    a_unwritten_zero :
    assert property (@(posedge clk) disable iff (!checking) (ring & ~written_q) == '0)
    else $error("entry set without a write since the clear");

    // ------------------------------------------------------------------------
    // Events
    // ------------------------------------------------------------------------
    // A pulse in the last clock of the reset is ignored
    reg counted_q;
    reg counted_disabled_q;

    always @(posedge clk) begin
        counted_q          <= rst_n && trigger;
        counted_disabled_q <= rst_n && trigger && !cfg_enable;
    end

    a_trigger_counted :
    assert property (@(posedge clk) disable iff (!checking) ev_trigger == counted_q)
    else $error("trigger not counted");

    a_disabled_trigger_counted :
    assert property (@(posedge clk) disable iff (!checking) ev_trigger_disabled == counted_disabled_q)
    else $error("trigger while disabled not counted apart");

endmodule

bind ahs_cdb_trigger ahs_cdb_trigger_chk #(
    .RING      (RING),
    .WINDOW_MAX(WINDOW_MAX)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .trigger            (trigger),
    .cfg_enable         (cfg_enable),
    .cfg_latency        (cfg_latency),
    .cfg_window         (cfg_window),
    .cfg_decide_age     (cfg_decide_age),
    .settings_clear     (settings_clear),
    .ts_reset_event     (ts_reset_event),
    .tick               (tick),
    .look_ts            (look_ts),
    .look_bit           (look_bit),
    .ev_trigger         (ev_trigger),
    .ev_trigger_disabled(ev_trigger_disabled),
    .history            (history_q),
    .ring               (ring_q),
    .write_ts           (write_ts),
    .selected           (selected)
);
