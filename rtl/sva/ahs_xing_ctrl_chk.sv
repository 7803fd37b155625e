// ============================================================================
// ahs_xing_ctrl_chk.sv : crossing handshake ordering checks
// ============================================================================
module ahs_xing_ctrl_chk (
    input wire       link_clk,
    input wire       link_rst_raw_n,
    input wire       sort_clk,
    input wire       sort_rst_raw_n,
    input wire       link_hold,
    input wire       link_clear,
    input wire       sort_hold,
    input wire       sort_clear,
    input wire       link_sees_sort_reset,
    input wire       sort_sees_link_reset,
    input wire [1:0] link_capture_seen,
    input wire [1:0] sort_capture_seen
);

    // The handshake starts from an unknown state and becomes known while
    // both resets are in view, so each side is checked once it has seen both
    // captures for a few of its clocks.
    localparam SETTLE_W = 3;
    localparam SETTLE_EDGES = 4;

    logic [SETTLE_W-1:0] link_settle;
    logic [SETTLE_W-1:0] sort_settle;
    logic                link_armed;
    logic                sort_armed;
    logic                link_cleared;
    logic                sort_cleared;

    initial begin
        link_settle = '0;
        sort_settle = '0;
        link_armed  = 1'b0;
        sort_armed  = 1'b0;
    end

    always @(posedge link_clk) begin
        if (!link_armed) begin
            link_settle <= (&link_capture_seen) ? link_settle + 1'b1 : '0;
        end
        if (link_settle == SETTLE_EDGES) begin
            link_armed <= 1'b1;
        end
        if (!link_hold) begin
            link_cleared <= 1'b0;
        end else if (link_clear) begin
            link_cleared <= 1'b1;
        end
    end

    always @(posedge sort_clk) begin
        if (!sort_armed) begin
            sort_settle <= (&sort_capture_seen) ? sort_settle + 1'b1 : '0;
        end
        if (sort_settle == SETTLE_EDGES) begin
            sort_armed <= 1'b1;
        end
        if (!sort_hold) begin
            sort_cleared <= 1'b0;
        end else if (sort_clear) begin
            sort_cleared <= 1'b1;
        end
    end

    // Properties keep their layout, because the formatter splits calls such as
    // $past and $stable across lines.
    // verilog_format: off
    // ------------------------------------------------------------------------
    // Link side
    // ------------------------------------------------------------------------
    a_link_clear_held :
    assert property (@(posedge link_clk) disable iff (!link_armed)
        link_clear |-> link_hold && sort_hold)
    else $error("link half cleared without both halves held");

    a_link_release :
    assert property (@(posedge link_clk) disable iff (!link_armed)
        link_hold ##1 !link_hold |-> $past(link_cleared))
    else $error("link hold released before its half was cleared");

    a_link_hold_rises :
    assert property (@(posedge link_clk) disable iff (!link_armed)
        !link_rst_raw_n || !sort_rst_raw_n |-> ##3 link_hold)
    else $error("link hold not raised within three clocks of a reset");

    a_link_sees_held :
    assert property (@(posedge link_clk) disable iff (!link_armed)
        link_sees_sort_reset |-> link_hold)
    else $error("link side reports a sort reset without holding");

    // ------------------------------------------------------------------------
    // Sort side
    // ------------------------------------------------------------------------
    a_sort_clear_held :
    assert property (@(posedge sort_clk) disable iff (!sort_armed)
        sort_clear |-> sort_hold && link_hold)
    else $error("sort half cleared without both halves held");

    a_sort_release :
    assert property (@(posedge sort_clk) disable iff (!sort_armed)
        sort_hold ##1 !sort_hold |-> $past(sort_cleared))
    else $error("sort hold released before its half was cleared");

    a_sort_hold_rises :
    assert property (@(posedge sort_clk) disable iff (!sort_armed)
        !link_rst_raw_n || !sort_rst_raw_n |-> ##3 sort_hold)
    else $error("sort hold not raised within three clocks of a reset");

    a_sort_sees_held :
    assert property (@(posedge sort_clk) disable iff (!sort_armed)
        sort_sees_link_reset |-> sort_hold)
    else $error("sort side reports a link reset without holding");
    // verilog_format: on

endmodule

bind ahs_xing_ctrl ahs_xing_ctrl_chk u_chk (
    .link_clk            (link_clk),
    .link_rst_raw_n      (link_rst_raw_n),
    .sort_clk            (sort_clk),
    .sort_rst_raw_n      (sort_rst_raw_n),
    .link_hold           (link_hold),
    .link_clear          (link_clear),
    .sort_hold           (sort_hold),
    .sort_clear          (sort_clear),
    .link_sees_sort_reset(link_sees_sort_reset),
    .sort_sees_link_reset(sort_sees_link_reset),
    .link_capture_seen   (link_capture_seen),
    .sort_capture_seen   (sort_capture_seen)
);
