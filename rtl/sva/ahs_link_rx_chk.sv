// ============================================================================
// ahs_link_rx_chk.sv : link receiver FIFO, marker and lock checks
// ============================================================================
module ahs_link_rx_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       cfg_enable,
    input wire       fifo_push,
    input wire [2:0] fifo_tag,
    input wire       fifo_commit,
    input wire       fifo_rollback,
    input wire       fifo_full,
    input wire       fifo_hold,
    input wire [1:0] lock_state,
    input wire       ev_frame_valid,
    input wire [2:0] ev_frame_outcome,
    input wire [4:0] ev_frame_hits,
    input wire       ev_symbol_err,
    input wire       ev_crc_frame,
    input wire       ev_jump,
    input wire       ev_lock_loss,
    input wire       mark_valid,
    input wire       boundary,
    input wire       frame_pushed,
    input wire       resync_wait
);

    // The reset is sampled by disable iff, which lint takes for a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */

    localparam [1:0] LOCK_HUNT = 2'd0;
    localparam [1:0] LOCK_VERIFY = 2'd1;
    localparam [1:0] LOCK_LOCKED = 2'd2;
    localparam [2:0] FRAME_GOOD = 3'd0;
    localparam [2:0] FRAME_CRC = 3'd2;
    localparam [2:0] FRAME_LAST = 3'd4;

    wire push_marker = fifo_push && fifo_tag[2];
    wire push_hit    = fifo_push && !fifo_tag[2];

    // uncommitted hits as seen by the FIFO
    logic [5:0] open_hits;
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) open_hits <= '0;
        else if (fifo_commit || fifo_rollback) open_hits <= '0;
        else if (push_hit) open_hits <= open_hits + 6'd1;
    end

    // ------------------------------------------------------------------------
    // FIFO write side
    // ------------------------------------------------------------------------
    a_commit_rollback :
    assert property (@(posedge clk) disable iff (!rst_n) !(fifo_commit && fifo_rollback))
    else $error("commit and rollback together");

    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full && !fifo_hold)
    else $error("push while the FIFO is full or held");

    a_marker_commit :
    assert property (@(posedge clk) disable iff (!rst_n) push_marker |-> fifo_commit)
    else $error("marker written without commit");

    a_marker_clean :
    assert property (@(posedge clk) disable iff (!rst_n) push_marker |-> open_hits == 6'd0)
    else $error("marker written behind uncommitted hits");

    a_marker_code :
    assert property (@(posedge clk) disable iff (!rst_n) push_marker |-> fifo_tag[1:0] != 2'd0)
    else $error("marker without a command code");

    a_hit_behind_marker :
    assert property (@(posedge clk) disable iff (!rst_n) push_hit |-> !mark_valid)
    else $error("hit written ahead of a waiting marker");

    a_hit_after_resync :
    assert property (@(posedge clk) disable iff (!rst_n) push_hit |-> !resync_wait)
    else $error("hit written before the marker that follows a hold");

    // From every hold on, the first entry written must be a marker.
    logic marker_owed;
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) marker_owed <= 1'b1;
        else if (fifo_hold) marker_owed <= 1'b1;
        else if (push_marker) marker_owed <= 1'b0;
    end

    a_hit_after_hold_marker :
    assert property (@(posedge clk) disable iff (!rst_n) push_hit |-> !marker_owed)
    else $error("hit written after a hold ahead of the resynchronizing marker");

    a_resync_end :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(resync_wait) |-> mark_valid)
    else $error("resynchronizing wait ended with no marker to write");

    a_hit_sub :
    assert property (@(posedge clk) disable iff (!rst_n) push_hit |-> !fifo_tag[1])
    else $error("hit entry with bit 33 set");

    a_frame_size :
    assert property (@(posedge clk) disable iff (!rst_n) open_hits <= 6'd16)
    else $error("more than 16 uncommitted hits");

    a_pushed_flag :
    assert property (@(posedge clk) disable iff (!rst_n) (open_hits != 6'd0) == frame_pushed)
    else $error("pushed flag disagrees with the uncommitted hits");

    a_rollback_needed :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_rollback |-> open_hits != 6'd0)
    else $error("rollback with nothing to discard");

    a_boundary_free :
    assert property (@(posedge clk) disable iff (!rst_n) boundary && mark_valid |-> push_marker)
    else $error("marker boundary would overwrite a waiting marker");

    // ------------------------------------------------------------------------
    // Lock state
    // ------------------------------------------------------------------------
    a_lock_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_state == LOCK_HUNT || lock_state == LOCK_VERIFY || lock_state == LOCK_LOCKED)
    else $error("illegal lock state");

    a_hunt_step :
    assert property (@(posedge clk) disable iff (!rst_n) lock_state == LOCK_HUNT |=> lock_state != LOCK_LOCKED)
    else $error("HUNT went straight to LOCKED");

    a_locked_step :
    assert property (@(posedge clk) disable iff (!rst_n) lock_state == LOCK_LOCKED |=> lock_state != LOCK_VERIFY)
    else $error("LOCKED went to VERIFY");

    a_lock_loss :
    assert property (@(posedge clk) disable iff (!rst_n)
        ev_lock_loss |-> lock_state == LOCK_HUNT && $past(
        lock_state
    ) == LOCK_LOCKED)
    else $error("lock loss event without a LOCKED to HUNT step");

    a_disabled_hunt :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        !cfg_enable
    ) |-> lock_state == LOCK_HUNT)
    else $error("disabled link left HUNT");

    // ------------------------------------------------------------------------
    // Statistics events
    // ------------------------------------------------------------------------
    a_frame_hits :
    assert property (@(posedge clk) disable iff (!rst_n) ev_frame_valid |-> ev_frame_hits <= 5'd16)
    else $error("frame with more than 16 hits");

    a_frame_outcome :
    assert property (@(posedge clk) disable iff (!rst_n) ev_frame_valid |-> ev_frame_outcome <= FRAME_LAST)
    else $error("illegal frame outcome");

    a_jump_good :
    assert property (@(posedge clk) disable iff (!rst_n)
        ev_jump && ev_frame_valid |-> ev_frame_outcome == FRAME_GOOD)
    else $error("counter jump on a frame that was not good");

    a_crc_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        ev_crc_frame && ev_frame_valid |-> ev_frame_outcome == FRAME_CRC)
    else $error("crc frame event disagrees with the outcome");

    a_disabled_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        !cfg_enable
    ) |-> !ev_frame_valid && !ev_symbol_err && !ev_crc_frame && !ev_jump && !ev_lock_loss)
    else $error("disabled link counted an event");

endmodule

bind ahs_link_rx ahs_link_rx_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_enable      (cfg_enable),
    .fifo_push       (fifo_push),
    .fifo_tag        (fifo_data[34:32]),
    .fifo_commit     (fifo_commit),
    .fifo_rollback   (fifo_rollback),
    .fifo_full       (fifo_full),
    .fifo_hold       (fifo_hold),
    .lock_state      (lock_state),
    .ev_frame_valid  (ev_frame_valid),
    .ev_frame_outcome(ev_frame_outcome),
    .ev_frame_hits   (ev_frame_hits),
    .ev_symbol_err   (ev_symbol_err),
    .ev_crc_frame    (ev_crc_frame),
    .ev_jump         (ev_jump),
    .ev_lock_loss    (ev_lock_loss),
    .mark_valid      (mark_valid_q),
    .boundary        (boundary),
    .frame_pushed    (frame_pushed_q),
    .resync_wait     (resync_wait_q)
);
