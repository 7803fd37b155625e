// ============================================================================
// ahs_ctrl_status_chk.sv : APB slave and bridge request checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_ctrl_status_chk #(
    parameter LINKS  = 12,
    parameter CAUSES = 7
) (
    input wire        clk,
    input wire        rst_n,
    input wire        xing_hold,
    input wire        xing_clear,
    input wire        link_in_reset,
    input wire        apb_psel,
    input wire        apb_penable,
    input wire        apb_pwrite,
    input wire [11:2] apb_paddr,
    input wire        apb_pready,
    input wire        apb_pslverr,
    input wire [31:0] apb_prdata,
    input wire        br_req_toggle,
    input wire        br_write,
    input wire [11:0] br_addr,
    input wire [31:0] br_wdata,
    input wire [ 3:0] br_strb,
    input wire        br_idle,
    input wire [ 1:0] apb_state,

    // statistics
    input wire [          LINKS-1:0] stat_clear_q,
    input wire [          LINKS-1:0] ev_masked_q,
    input wire [          LINKS-1:0] ev_range_q,
    input wire [          LINKS-1:0] ev_late_ext_q,
    input wire [          LINKS-1:0] ev_late_rtr_q,
    input wire [          LINKS-1:0] ev_early_q,
    input wire [          LINKS-1:0] ev_quota_q,
    input wire [          LINKS-1:0] ev_overflow_q,
    input wire [          LINKS-1:0] ev_stored_q,
    input wire [LINKS*CAUSES*32-1:0] stat_q
);

    // A setup phase counts only when sampled out of reset.
    wire setup_phase = rst_n && apb_psel && !apb_penable;
    wire access_phase = apb_psel && apb_penable;

    // Link-domain addresses go through the bridge; the rest answer locally.
    wire link_addr = (apb_paddr[11:8] == 4'h1) ||
        ((apb_paddr[11:10] == 2'b10) && (apb_paddr[5:2] <= 4'd8) && (apb_paddr[9:6] < LINKS));

    // ------------------------------------------------------------------------
    // APB responses
    // ------------------------------------------------------------------------
    // From the second edge of a reset, because a simulation that starts
    // with the reset already low has no edge to clear the flops at once.
    a_pready_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_pready)
    else $error("PREADY while in reset");

    a_pready_access :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> access_phase)
    else $error("PREADY outside the access phase");

    a_pslverr_ready :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
    else $error("PSLVERR without PREADY");

    a_pready_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready)
    else $error("PREADY held past the end of a transfer");

    a_read_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && !apb_pwrite ##1 access_phase |-> !apb_pready || apb_pslverr)
    else $error("read answered OKAY without a wait state");

    a_sort_read_one_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && !apb_pwrite && !link_addr ##1 access_phase |-> !apb_pready ##1 apb_pready)
    else $error("sort-domain read does not take exactly one wait state");

    a_sort_write_no_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && apb_pwrite && !link_addr ##1 access_phase |-> apb_pready)
    else $error("sort-domain write not answered in the first access cycle");

    a_link_blocked_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && link_addr && (link_in_reset || xing_hold) ##1 access_phase |->
            apb_pready && apb_pslverr)
    else $error("link access during a link reset not refused at once");

    a_error_read_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        apb_pready && apb_pslverr && !apb_pwrite |-> (apb_prdata == 32'd0))
    else $error("failed read returned data");

    // ------------------------------------------------------------------------
    // Bridge request
    // ------------------------------------------------------------------------
    a_br_one_request :
    assert property (@(posedge clk) disable iff (!rst_n || xing_clear) !br_idle && $past(
        !br_idle
    ) |-> $stable(
        br_req_toggle
    ))
    else $error("second bridge request while one is outstanding");

    a_br_fields_held :
    assert property (@(posedge clk) disable iff (!rst_n || xing_hold) !br_idle && $past(
        !br_idle
    ) |-> $stable(
        br_write
    ) && $stable(
        br_addr
    ) && $stable(
        br_wdata
    ) && $stable(
        br_strb
    ))
    else $error("bridge request fields changed while outstanding");

    a_br_no_launch_blocked :
    assert property (@(posedge clk) disable iff (!rst_n || xing_clear)
        (link_in_reset || xing_hold) |=> $stable(
        br_req_toggle
    ))
    else $error("bridge request launched while the link domain is in reset");

    a_state_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(apb_state))
    else $error("APB state unknown");

    // ------------------------------------------------------------------------
    // Statistics counters
    // ------------------------------------------------------------------------
    function automatic logic [31:0] counter_step(input logic [31:0] count,
                                                 input logic [1:0] increment, input logic clear);
        logic [32:0] sum;
        sum = {1'b0, count} + {31'd0, increment};
        if (clear) return {30'd0, increment};
        return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    endfunction

    for (genvar link = 0; link < LINKS; link++) begin : g_stat_link
        wire [CAUSES*2-1:0] increment = {
            {1'b0, ev_stored_q[link]},
            {1'b0, ev_overflow_q[link]},
            {1'b0, ev_quota_q[link]},
            {1'b0, ev_early_q[link]},
            {1'b0, ev_late_ext_q[link]} + {1'b0, ev_late_rtr_q[link]},
            {1'b0, ev_range_q[link]},
            {1'b0, ev_masked_q[link]}
        };

        // Expected values are registered, because a $past of a function
        // argument was sampled wrongly by Verilator.
        for (genvar cause = 0; cause < CAUSES; cause++) begin : g_cause
            localparam int BASE = (link * CAUSES + cause) * 32;

            logic [31:0] expected_q;
            logic        expected_valid_q;

            always_ff @(posedge clk) begin
                expected_q <= counter_step(
                    stat_q[BASE+:32], increment[cause*2+:2], stat_clear_q[link]
                );
                expected_valid_q <= rst_n;
            end

            a_counter_step :
            assert property (@(posedge clk) disable iff (!rst_n)
                expected_valid_q |-> stat_q[BASE+:32] == expected_q)
            else $error("statistics counter %0d of link %0d stepped wrongly", cause, link);
        end
    end

endmodule

bind ahs_ctrl_status ahs_ctrl_status_chk #(
    .LINKS (LINKS),
    .CAUSES(CAUSES)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .xing_hold    (xing_hold),
    .xing_clear   (xing_clear),
    .link_in_reset(link_in_reset),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_paddr    (apb_paddr[11:2]),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .apb_prdata   (apb_prdata),
    .br_req_toggle(br_req_toggle),
    .br_write     (br_write),
    .br_addr      (br_addr),
    .br_wdata     (br_wdata),
    .br_strb      (br_strb),
    .br_idle      (br_idle),
    .apb_state    (apb_state),
    .stat_clear_q (stat_clear_q),
    .ev_masked_q  (ev_masked_q),
    .ev_range_q   (ev_range_q),
    .ev_late_ext_q(ev_late_ext_q),
    .ev_late_rtr_q(ev_late_rtr_q),
    .ev_early_q   (ev_early_q),
    .ev_quota_q   (ev_quota_q),
    .ev_overflow_q(ev_overflow_q),
    .ev_stored_q  (ev_stored_q),
    .stat_q       (stat_q)
);
