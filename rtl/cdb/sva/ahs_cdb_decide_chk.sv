// ============================================================================
// ahs_cdb_decide_chk.sv : ring bit final at every head decision
// ============================================================================
module ahs_cdb_decide_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        cfg_mode,
    input wire [ 9:0] cfg_decide_age,
    input wire [10:0] cfg_age_limit,
    input wire [10:0] tick,
    input wire [10:0] look_ts,
    input wire        look_bit,
    input wire        of_valid,
    input wire        ev_discard
);

    // verilog_format: off
    localparam TICK_W = 11;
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

    // ------------------------------------------------------------------------
    // Ring bit of the head
    // ------------------------------------------------------------------------
    // The write index passes a tick when the tick is DECIDE_AGE old, so the
    // bit of an older tick is final. This holds also for a tick whose write
    // came before the last clear or was skipped when DECIDE_AGE fell,
    // because the clear left its bit clear and no later trigger selects it.
    wire [TICK_W-1:0] look_age = tick - look_ts;
    wire              look_final = look_age > {1'b0, cfg_decide_age};
    reg               look_final_q;
    reg               mode_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            look_final_q <= 1'b0;
            mode_q       <= 1'b0;
        end else begin
            look_final_q <= look_final;
            mode_q       <= cfg_mode;
        end
    end

    // ------------------------------------------------------------------------
    // Decisions in triggered mode
    // ------------------------------------------------------------------------
    // A matched head is offered to the output FIFO in its decision clock,
    // and a discard is an event flop one clock after it.
    a_send_after_final :
    assert property (@(posedge clk) disable iff (!checking) of_valid && !cfg_mode |-> look_final && look_bit)
    else $error("head of tick %0d sent before its ring bit is final", look_ts);

    a_discard_after_final :
    assert property (@(posedge clk) disable iff (!checking) ev_discard && !mode_q |-> look_final_q)
    else $error("head discarded before its ring bit was final");

    a_discard_in_triggered_mode :
    assert property (@(posedge clk) disable iff (!checking) ev_discard |-> !mode_q)
    else $error("discard in triggerless mode");

    // The final bit stays valid while the age is within AGE_LIMIT
    a_settings_fit_ring :
    assert property (@(posedge clk) disable iff (!checking) {1'b0, cfg_decide_age} < cfg_age_limit)
    else $error("DECIDE_AGE not below AGE_LIMIT");

    // ------------------------------------------------------------------------
    // Corner cases
    // ------------------------------------------------------------------------
    c_send_first_final :
    cover property (@(posedge clk) disable iff (!checking)
        of_valid && !cfg_mode && look_age == {1'b0, cfg_decide_age} + 11'd1);

    c_discard_first_final :
    cover property (@(posedge clk) disable iff (!checking) !cfg_mode ##1 ev_discard && ($past(
        look_age
    ) == $past(
        {1'b0, cfg_decide_age}
    ) + 11'd1));

endmodule

bind ahs_cdb_top ahs_cdb_decide_chk u_decide_chk (
    .clk           (clk),
    .rst_n         (block_rst_n),
    .cfg_mode      (cfg_mode),
    .cfg_decide_age(cfg_decide_age),
    .cfg_age_limit (cfg_age_limit),
    .tick          (tick),
    .look_ts       (look_ts),
    .look_bit      (look_bit),
    .of_valid      (of_valid),
    .ev_discard    (ev_discard)
);
