// ============================================================================
// ahs_xing_ctrl.v : crossing isolate and clear handshake
// ============================================================================
module ahs_xing_ctrl (
    input wire link_clk,
    input wire link_rst_raw_n,
    input wire sort_clk,
    input wire sort_rst_raw_n,

    // link-side crossing control
    output wire link_hold,
    output wire link_clear,

    // sort-side crossing control
    output wire sort_hold,
    output wire sort_clear,

    // each side's view of the other domain's reset
    output wire link_sees_sort_reset,
    output wire sort_sees_link_reset
);

    // Crossing state is cleared synchronously, one half at a time and only
    // while the other half holds. An asynchronous clear would change flops
    // that the other domain is still sampling, which could then read a
    // half-cleared pointer and replay stale entries.

    // ------------------------------------------------------------------------
    // Handshake phases
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam               PHASE_W       = 2;
    localparam [PHASE_W-1:0] PHASE_RUN     = 2'b00;
    localparam [PHASE_W-1:0] PHASE_HOLD    = 2'b01;
    localparam [PHASE_W-1:0] PHASE_CLEAR   = 2'b11;
    localparam [PHASE_W-1:0] PHASE_RELEASE = 2'b10;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Raw reset capture
    // ------------------------------------------------------------------------
    // A pulse of any width sets its flag at once, and the flag falls at the
    // first clock edge after the pin is released. The flag is used only
    // through the two synchronizer flops below, so its release may come at
    // any time against the clock.
    reg link_capture_link;
    reg link_capture_sort;
    reg sort_capture_link;
    reg sort_capture_sort;

    always @(posedge link_clk or negedge link_rst_raw_n) begin
        if (!link_rst_raw_n) begin
            link_capture_link <= 1'b1;
        end else begin
            link_capture_link <= 1'b0;
        end
    end

    always @(posedge link_clk or negedge sort_rst_raw_n) begin
        if (!sort_rst_raw_n) begin
            link_capture_sort <= 1'b1;
        end else begin
            link_capture_sort <= 1'b0;
        end
    end

    always @(posedge sort_clk or negedge link_rst_raw_n) begin
        if (!link_rst_raw_n) begin
            sort_capture_link <= 1'b1;
        end else begin
            sort_capture_link <= 1'b0;
        end
    end

    always @(posedge sort_clk or negedge sort_rst_raw_n) begin
        if (!sort_rst_raw_n) begin
            sort_capture_sort <= 1'b1;
        end else begin
            sort_capture_sort <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Synchronizers
    // ------------------------------------------------------------------------
    // None of these take an asynchronous reset, because a raw reset must
    // reach the outputs only through a clock edge. Both clocks run during
    // reset, so every stage is loaded within two edges.
    // verilog_format: off
    localparam CAPTURE_W    = 2;
    localparam FOLLOW_W     = PHASE_W + 1;
    localparam AGE_W        = 2;
    localparam QUIET_CYCLES = 24;
    // verilog_format: on

    wire [CAPTURE_W-1:0] link_capture_seen;
    wire [CAPTURE_W-1:0] sort_capture_seen;
    wire [  PHASE_W-1:0] link_phase_seen;
    wire [ FOLLOW_W-1:0] sort_follow_seen;

    reg  [  PHASE_W-1:0] sort_phase;
    reg  [  PHASE_W-1:0] link_echo;
    reg                  link_pend;

    ahs_sync_bit #(
        .WIDTH(CAPTURE_W)
    ) u_link_capture_sync (
        .clk  (link_clk),
        .rst_n(1'b1),
        .clear(1'b0),
        .d    ({link_capture_sort, link_capture_link}),
        .q    (link_capture_seen)
    );

    ahs_sync_bit #(
        .WIDTH(CAPTURE_W)
    ) u_sort_capture_sync (
        .clk  (sort_clk),
        .rst_n(1'b1),
        .clear(1'b0),
        .d    ({sort_capture_link, sort_capture_sort}),
        .q    (sort_capture_seen)
    );

    ahs_sync_bit #(
        .WIDTH(PHASE_W)
    ) u_link_phase_sync (
        .clk  (link_clk),
        .rst_n(1'b1),
        .clear(1'b0),
        .d    (sort_phase),
        .q    (link_phase_seen)
    );

    ahs_sync_bit #(
        .WIDTH(FOLLOW_W)
    ) u_sort_follow_sync (
        .clk  (sort_clk),
        .rst_n(1'b1),
        .clear(1'b0),
        .d    ({link_pend, link_echo}),
        .q    (sort_follow_seen)
    );

    // ------------------------------------------------------------------------
    // Sort side, leader
    // ------------------------------------------------------------------------
    reg [QUIET_CYCLES-1:0] sort_quiet;

    // The sort side steps through the four phases and the link side echoes
    // each one once it has acted on it. The leader moves on only when the
    // echo equals its own phase, whatever the clock ratio.
    // verilog_format: off
    wire               sort_own_reset    = sort_capture_seen[0];
    wire               sort_other_reset  = sort_capture_seen[1];
    wire               sort_any_reset    = sort_own_reset | sort_other_reset;
    wire [PHASE_W-1:0] sort_echo         = sort_follow_seen[PHASE_W-1:0];
    wire               sort_link_request = sort_follow_seen[PHASE_W];
    wire               sort_echo_match   = (sort_echo == sort_phase);
    wire               sort_force        = sort_own_reset & sort_other_reset;
    wire               sort_settled      = &sort_quiet;
    // verilog_format: on

    reg                sort_pend;
    reg                sort_hold_q;
    reg                sort_clear_q;
    reg                sort_sees_q;

    reg  [PHASE_W-1:0] sort_phase_next;
    reg                sort_pend_next;
    reg                sort_hold_next;
    reg                sort_sees_next;

    // The link request is used only with a RUN echo, which the link side
    // sends at least two of its edges after it last changed the request.
    always @(*) begin
        case (sort_phase)
            PHASE_HOLD: begin
                if (sort_echo_match && sort_settled) begin
                    sort_phase_next = PHASE_CLEAR;
                end else begin
                    sort_phase_next = PHASE_HOLD;
                end
            end
            PHASE_CLEAR: begin
                if (sort_echo_match && sort_clear_q && !sort_any_reset) begin
                    sort_phase_next = PHASE_RELEASE;
                end else begin
                    sort_phase_next = PHASE_CLEAR;
                end
            end
            PHASE_RELEASE: begin
                if (sort_echo_match) begin
                    sort_phase_next = PHASE_RUN;
                end else begin
                    sort_phase_next = PHASE_RELEASE;
                end
            end
            default: begin
                if (sort_echo_match && (sort_pend || sort_link_request)) begin
                    sort_phase_next = PHASE_HOLD;
                end else begin
                    sort_phase_next = PHASE_RUN;
                end
            end
        endcase

        // The handshake flops have no reset. While both domains are in
        // reset the phase is loaded with HOLD, which gives a known state from
        // power-up (the link side follows through its view of the phase).
        // Echoes of the round that a load cuts short can still be in the
        // synchronizers and would walk the new round through CLEAR and
        // RELEASE, so HOLD is left only QUIET_CYCLES clocks after the load
        // ends. That covers four link clocks and three sort clocks, the
        // longest time an echo can lag the phase, up to a clock ratio of
        // five. Outside this case the phase only moves forward.
        if (sort_force) begin
            sort_phase_next = PHASE_HOLD;
        end
    end

    always @(*) begin
        sort_pend_next = sort_any_reset
            | (sort_pend & ~((sort_phase == PHASE_CLEAR) && (sort_phase_next == PHASE_RELEASE)));
        sort_hold_next = sort_pend_next | (sort_phase_next != PHASE_RUN);
        sort_sees_next = sort_other_reset | (sort_sees_q & sort_hold_next);
    end

    // Emptied on every load cycle, whatever the phase. A test on the phase
    // here is unknown at power-up in a gate netlist, and the unknown then
    // outlasts a short load and stalls the handshake.
    always @(posedge sort_clk) begin
        if (sort_force) begin
            sort_quiet <= {QUIET_CYCLES{1'b0}};
        end else begin
            sort_quiet <= {sort_quiet[QUIET_CYCLES-2:0], 1'b1};
        end
    end

    always @(posedge sort_clk) begin
        sort_phase   <= sort_phase_next;
        sort_pend    <= sort_pend_next;
        sort_hold_q  <= sort_hold_next;
        sort_clear_q <= (sort_phase_next == PHASE_CLEAR);
        sort_sees_q  <= sort_sees_next;
    end

    // ------------------------------------------------------------------------
    // Link side, follower
    // ------------------------------------------------------------------------
    // verilog_format: off
    wire link_own_reset   = link_capture_seen[0];
    wire link_other_reset = link_capture_seen[1];
    wire link_any_reset   = link_own_reset | link_other_reset;
    // verilog_format: on

    reg                link_hold_q;
    reg                link_clear_q;
    reg                link_sees_q;
    reg  [  AGE_W-1:0] link_release_age;

    reg  [PHASE_W-1:0] link_echo_next;
    reg                link_pend_next;
    reg                link_hold_next;
    reg                link_sees_next;

    // The CLEAR echo is sent once this half has been cleared for a cycle
    // with no reset in view. A reset seen after that keeps the request up,
    // so this half stays held and the leader runs another round.
    //
    // The RELEASE echo waits two link clocks after this half is released.
    // Registers that restart from their cleared value (the tick counter in
    // gray code) then step normally before the sort half samples them.
    always @(*) begin
        case (link_phase_seen)
            PHASE_HOLD: begin
                link_echo_next = PHASE_HOLD;
            end
            PHASE_CLEAR: begin
                if ((link_echo == PHASE_CLEAR) || (link_clear_q && !link_any_reset)) begin
                    link_echo_next = PHASE_CLEAR;
                end else begin
                    link_echo_next = PHASE_HOLD;
                end
            end
            PHASE_RELEASE: begin
                if (&link_release_age) begin
                    link_echo_next = PHASE_RELEASE;
                end else begin
                    link_echo_next = link_echo;
                end
            end
            default: begin
                link_echo_next = PHASE_RUN;
            end
        endcase
    end

    always @(*) begin
        link_pend_next = link_any_reset
            | (link_pend & ~((link_echo != PHASE_CLEAR) && (link_echo_next == PHASE_CLEAR)));
        link_hold_next = link_pend_next
            | (link_phase_seen == PHASE_HOLD)
            | (link_phase_seen == PHASE_CLEAR);
        link_sees_next = link_other_reset | (link_sees_q & link_hold_next);
    end

    always @(posedge link_clk) begin
        link_echo        <= link_echo_next;
        link_pend        <= link_pend_next;
        link_hold_q      <= link_hold_next;
        link_clear_q     <= (link_phase_seen == PHASE_CLEAR);
        link_sees_q      <= link_sees_next;
        link_release_age <= {link_release_age[AGE_W-2:0], (link_phase_seen == PHASE_RELEASE)};
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign link_hold            = link_hold_q;
    assign link_clear           = link_clear_q;
    assign sort_hold            = sort_hold_q;
    assign sort_clear           = sort_clear_q;
    assign link_sees_sort_reset = link_sees_q;
    assign sort_sees_link_reset = sort_sees_q;

endmodule
