// ============================================================================
// ahs_tf_geom_chk.sv : geometry lane delay, event and table write checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_tf_geom_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       geo_wr_en,
    input wire [1:0] rx_hit_valid,
    input wire       rx_start,
    input wire       rx_commit,
    input wire       rx_commit_lost,
    input wire       rx_discard,
    input wire [1:0] gh_valid,
    input wire [1:0] gh_unused,
    input wire       gs_start,
    input wire       gs_commit,
    input wire       gs_commit_lost,
    input wire       gs_discard
);

    `include "ahs_tf_defs.vh"

    localparam STAGES = AHS_TF_GEOM_STAGES;

    wire [1:0] gh_any = gh_valid | gh_unused;
    wire gs_hits = (gh_any != 2'b00);

    // clocks since reset, up to the lane depth
    logic [3:0] warm;
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) warm <= 4'd0;
        else if (warm < STAGES) warm <= warm + 4'd1;
    end

    // slice open at the input and at the output of the lanes
    logic rx_open;
    logic gs_open;
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rx_open <= 1'b0;
            gs_open <= 1'b0;
        end else begin
            if (rx_start) rx_open <= 1'b1;
            else if (rx_commit || rx_discard) rx_open <= 1'b0;
            if (gs_start) gs_open <= 1'b1;
            else if (gs_commit || gs_discard) gs_open <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Fixed delay
    // ------------------------------------------------------------------------
    a_hit_delay :
    assert property (@(posedge clk) disable iff (!rst_n) (warm == STAGES) |-> gh_any == $past(
        rx_hit_valid, STAGES
    ))
    else $error("hit lanes not delayed by the geometry stages");

    a_event_delay :
    assert property (@(posedge clk) disable iff (!rst_n)
        (warm == STAGES) |-> {gs_start, gs_commit, gs_discard} ==
            $past(
        {rx_start, rx_commit, rx_discard}, STAGES
    ))
    else $error("slice events not delayed by the geometry stages");

    a_lost_delay :
    assert property (@(posedge clk) disable iff (!rst_n) gs_commit |-> gs_commit_lost == $past(
        rx_commit_lost, STAGES
    ))
    else $error("lost flag not carried with its commit");

    a_lane_disjoint :
    assert property (@(posedge clk) disable iff (!rst_n) (gh_valid & gh_unused) == 2'b00)
    else $error("hit both positioned and dropped as unused");

    // ------------------------------------------------------------------------
    // Events toward the store
    // ------------------------------------------------------------------------
    a_one_event :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {gs_hits, gs_start, gs_commit, gs_discard}
    ))
    else $error("two events, or an event with hits, toward the store");

    a_nesting :
    assert property (@(posedge clk) disable iff (!rst_n)
        (gs_start |-> !gs_open) and ((gs_commit || gs_discard || gs_hits) |-> gs_open))
    else $error("store events out of start, hits, commit or discard order");

    // ------------------------------------------------------------------------
    // Table writes
    // ------------------------------------------------------------------------
    // A write is allowed only while no slice is open and no hit is in the
    // lanes, so every slice sees one table.
    a_write_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        geo_wr_en |-> !rx_open && !gs_open && (rx_hit_valid == 2'b00) && !rx_start)
    else $error("geometry written while a slice passes the lanes");

endmodule

bind ahs_tf_geom ahs_tf_geom_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .geo_wr_en     (geo_wr_en),
    .rx_hit_valid  (rx_hit_valid),
    .rx_start      (rx_start),
    .rx_commit     (rx_commit),
    .rx_commit_lost(rx_commit_lost),
    .rx_discard    (rx_discard),
    .gh_valid      (gh_valid),
    .gh_unused     (gh_unused),
    .gs_start      (gs_start),
    .gs_commit     (gs_commit),
    .gs_commit_lost(gs_commit_lost),
    .gs_discard    (gs_discard)
);
