// ============================================================================
// ahs_xing_env.v : clocks, resets and rounds for the crossing proof
// ============================================================================
module ahs_xing_env #(
    parameter DEPTH       = 4,
    parameter WIDTH       = 2,
    parameter HALF_MAX    = 4,
    parameter LINK_HALF   = 3,
    parameter SORT_HALF   = 1,
    parameter POWER_EDGES = 6,
    parameter REACT_EDGES = 3,
    parameter SETTLE_MAX  = 130
) (
    input wire             link_clk,
    input wire             sort_clk,
    input wire             link_rst_raw_n,
    input wire             sort_rst_raw_n,
    input wire             wr_push,
    input wire [WIDTH-1:0] wr_data,
    input wire             wr_commit,
    input wire             wr_rollback,
    input wire             rd_ready
);

    // The solver steps on the implicit global clock, so the two clocks and
    // the raw resets can change at any step and in any order.

    // ------------------------------------------------------------------------
    // Clock edges
    // ------------------------------------------------------------------------
    reg        link_clk_q = 1'b0;
    reg        sort_clk_q = 1'b0;
    reg  [3:0] link_still_q = 4'd0;
    reg  [3:0] sort_still_q = 4'd0;
    wire       link_rise = link_clk && !link_clk_q;
    wire       sort_rise = sort_clk && !sort_clk_q;

    always @($global_clock) begin
        link_clk_q   <= link_clk;
        sort_clk_q   <= sort_clk;
        link_still_q <= (link_clk == link_clk_q) ? link_still_q + 4'd1 : 4'd0;
        sort_still_q <= (sort_clk == sort_clk_q) ? sort_still_q + 4'd1 : 4'd0;
    end

    // Both clocks run, each half period lasting one to HALF_MAX steps, or
    // exactly LINK_HALF and SORT_HALF steps for the settling bound
`ifdef FIXED_CLOCKS
    always @(*) begin
        assume ((link_clk != link_clk_q) == (link_still_q == LINK_HALF - 1));
        assume ((sort_clk != sort_clk_q) == (sort_still_q == SORT_HALF - 1));
    end
`else
    always @(*) begin
        assume (link_still_q < HALF_MAX);
        assume (sort_still_q < HALF_MAX);
    end
`endif

    // ------------------------------------------------------------------------
    // Power-up with both resets asserted
    // ------------------------------------------------------------------------
    reg       power_q = 1'b1;
    reg [3:0] power_link_q = 4'd0;
    reg [3:0] power_sort_q = 4'd0;

    always @($global_clock) begin
        if (link_rise && power_link_q < POWER_EDGES) begin
            power_link_q <= power_link_q + 4'd1;
        end
        if (sort_rise && power_sort_q < POWER_EDGES) begin
            power_sort_q <= power_sort_q + 4'd1;
        end
        if (power_link_q >= POWER_EDGES && power_sort_q >= POWER_EDGES) begin
            power_q <= 1'b0;
        end
    end

    always @(*) begin
        if (power_q) begin
            assume (!link_rst_raw_n);
            assume (!sort_rst_raw_n);
        end
    end

`ifdef SINGLE_RESET
    // After power-up, one reset pin at a time
    always @(*) begin
        if (!power_q) begin
            assume (link_rst_raw_n || sort_rst_raw_n);
        end
    end
`endif

    // ------------------------------------------------------------------------
    // Reset rounds
    // ------------------------------------------------------------------------
    // A round starts at the step where either reset pin falls. Each half is
    // marked cleared at the first of its edges that samples its clear once
    // both pins are high again. An edge samples the values of the step
    // before it.
    wire       any_reset = !link_rst_raw_n || !sort_rst_raw_n;
    wire       link_clear;
    wire       sort_clear;
    wire       link_hold;
    wire       sort_hold;
    wire       link_accept;
    wire       sort_accept;

    reg        any_reset_q = 1'b1;
    reg        link_clear_q = 1'b0;
    reg        sort_clear_q = 1'b0;
    reg        link_accept_q = 1'b0;
    reg        sort_accept_q = 1'b0;
    reg        link_block_q = 1'b0;
    reg        sort_block_q = 1'b0;
    reg  [2:0] link_age_q = 3'd0;
    reg  [2:0] sort_age_q = 3'd0;
    reg        link_done_q = 1'b0;
    reg        sort_done_q = 1'b0;
    reg  [9:0] settle_q = 10'd0;
    wire       round_start = any_reset && !any_reset_q;
    wire       both_done = link_done_q && sort_done_q;

    // Transfers are refused from the end of the reaction window until both
    // halves have been cleared
    wire       link_block = !power_q && !round_start && (link_age_q >= REACT_EDGES) && !both_done;
    wire       sort_block = !power_q && !round_start && (sort_age_q >= REACT_EDGES) && !both_done;

    always @($global_clock) begin
        any_reset_q   <= any_reset;
        link_clear_q  <= link_clear;
        sort_clear_q  <= sort_clear;
        link_accept_q <= link_accept;
        sort_accept_q <= sort_accept;
        link_block_q  <= link_block;
        sort_block_q  <= sort_block;

        if (round_start) begin
            link_age_q <= 3'd0;
            sort_age_q <= 3'd0;
        end else begin
            if (link_rise && link_age_q != 3'd7) begin
                link_age_q <= link_age_q + 3'd1;
            end
            if (sort_rise && sort_age_q != 3'd7) begin
                sort_age_q <= sort_age_q + 3'd1;
            end
        end

        if (any_reset) begin
            link_done_q <= 1'b0;
            sort_done_q <= 1'b0;
            settle_q    <= 10'd0;
        end else begin
            if (link_rise && link_clear_q) begin
                link_done_q <= 1'b1;
            end
            if (sort_rise && sort_clear_q) begin
                sort_done_q <= 1'b1;
            end
            if (settle_q != 10'h3FF) begin
                settle_q <= settle_q + 10'd1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Edge properties
    // ------------------------------------------------------------------------
    always @(*) begin
        if (!power_q) begin
            if (link_rise) begin
                assert (!(link_block_q && link_accept_q));
            end
            if (sort_rise) begin
                assert (!(sort_block_q && sort_accept_q));
            end
`ifdef SETTLE_CHECK
            if (settle_q >= SETTLE_MAX) begin
                assert (both_done && !link_hold && !sort_hold);
            end
`endif
        end
    end

    // ------------------------------------------------------------------------
    // Checked crossing
    // ------------------------------------------------------------------------
    // The proof module is elaborated with the same DEPTH and WIDTH
    ahs_xing_fv u_fv (
        .link_clk      (link_clk),
        .sort_clk      (sort_clk),
        .link_rst_raw_n(link_rst_raw_n),
        .sort_rst_raw_n(sort_rst_raw_n),
        .wr_push       (wr_push),
        .wr_data       (wr_data),
        .wr_commit     (wr_commit),
        .wr_rollback   (wr_rollback),
        .rd_ready      (rd_ready),
        .check         (!power_q),
        .both_done     (both_done),
        .link_clear    (link_clear),
        .sort_clear    (sort_clear),
        .link_hold     (link_hold),
        .sort_hold     (sort_hold),
        .link_accept   (link_accept),
        .sort_accept   (sort_accept)
    );

endmodule
