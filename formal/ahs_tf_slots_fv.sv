// ============================================================================
// ahs_tf_slots_fv.sv : hit store slot ownership proofs
// ============================================================================
// The hit store alone. Slice events follow the receiver's rules and reach
// the store two geometry clocks later. Steps are taken and ended as the
// scan and the enumerator may, oldest first.
module ahs_tf_slots_fv #(
    parameter H = 4
) (
    input wire clk,
    input wire rst_n,

    // receiver decisions
    input wire       start_now,
    input wire       adjacent_now,
    input wire       end_now,
    input wire       end_commit,
    input wire       lost_now,
    input wire [1:0] hits_now,
    input wire       rx_idle,

    // hit data at the store
    input wire [ 2*2-1:0] gh_layer,
    input wire [2*16-1:0] gh_x,
    input wire [2*16-1:0] gh_y,
    input wire [2*16-1:0] gh_z,
    input wire [2*16-1:0] gh_phi,
    input wire [2*32-1:0] gh_word,
    input wire [     7:0] gs_start_epoch,
    input wire [    29:0] gs_start_bucket,
    input wire [    31:0] gs_start_skipped,
    input wire [    29:0] gs_start_seq,

    // scan and enumerator
    input wire                   take_now,
    input wire                   end_step_now,
    input wire                   scan_idle,
    input wire                   enum_idle,
    input wire [        3*2-1:0] rd_slot,
    input wire [3*$clog2(H)-1:0] rd_index,
    input wire [            1:0] rec_slot
);

    `include "ahs_tf_defs.vh"

    localparam SLOTS = AHS_TF_SLOTS;
    localparam [2:0] SLOT_FREE = 3'd0;
    localparam [2:0] SLOT_LOADING = 3'd1;
    localparam [2:0] SLOT_COMPLETE = 3'd2;
    localparam [2:0] SLOT_ACTIVE = 3'd3;
    localparam [2:0] SLOT_DONE = 3'd4;

    integer s;
    integer step;

    // ------------------------------------------------------------------------
    // Receiver and geometry delay
    // ------------------------------------------------------------------------
    reg       rx_open_q;
    reg       adjacent_ok_q;
    reg [6:0] rx_q;
    reg [6:0] geo1_q;
    reg [6:0] geo2_q;

    wire [2:0] st_slots_free;
    wire rx_event = start_now || end_now;

    // bundle: start, adjacent, commit, discard, lost, hit valid by lane
    wire [6:0] rx_next = {
        start_now,
        start_now && adjacent_now,
        end_now && end_commit,
        end_now && !end_commit,
        end_now && lost_now,
        rx_event ? 2'b00 : hits_now
    };

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rx_open_q     <= 1'b0;
            adjacent_ok_q <= 1'b0;
            rx_q          <= 7'd0;
            geo1_q        <= 7'd0;
            geo2_q        <= 7'd0;
        end else begin
            rx_q   <= rx_next;
            geo1_q <= rx_q;
            geo2_q <= geo1_q;
            if (start_now) begin
                rx_open_q <= 1'b1;
            end
            if (end_now) begin
                rx_open_q     <= 1'b0;
                adjacent_ok_q <= end_commit;
            end
            if (rx_idle) begin
                adjacent_ok_q <= 1'b0;
            end
        end
    end

    // A start needs a free slot for itself and for every start still on
    // its way to the store. A header inside a slice discards it and starts
    // the next slice a clock later, so a start never meets an end.
    wire [2:0] starts_pending = {2'd0, rx_q[6]} + {2'd0, geo1_q[6]} + {2'd0, geo2_q[6]};

    always @(*) begin
        if (start_now) begin
            assume (!rx_open_q && st_slots_free > starts_pending && !end_now);
        end
        if (adjacent_now) begin
            assume (adjacent_ok_q);
        end
        if (end_now) begin
            assume (rx_open_q);
        end
        if (hits_now != 2'b00) begin
            assume (rx_open_q && hits_now != 2'b10);
        end
        if (rx_idle) begin
            assume (!rx_open_q && !start_now && rx_q == 7'd0);
        end
    end

    wire       gs_start = geo2_q[6];
    wire       gs_start_adjacent = geo2_q[5];
    wire       gs_commit = geo2_q[4];
    wire       gs_discard = geo2_q[3];
    wire       gs_commit_lost = geo2_q[2];
    wire [1:0] gh_valid = geo2_q[1:0];
    wire [1:0] gh_unused = 2'b00;

    // ------------------------------------------------------------------------
    // Hit store
    // ------------------------------------------------------------------------
    wire                   st_commit;
    wire [        3*7-1:0] st_commit_taken;
    wire [       3*16-1:0] st_commit_drop;
    wire [         16-1:0] st_commit_unused;
    wire [    2*SLOTS-1:0] st_slot_state;
    wire                   core_idle;
    wire                   sq_valid;
    wire [            1:0] sq_slot;
    wire [            1:0] sq_prev_slot;
    wire                   sq_adjacent;
    wire [   $clog2(H):0]  sq_seeds_prev;
    wire [   $clog2(H):0]  sq_seeds_cur;
    wire [SLOTS*H*16-1:0]  win_in_phi;
    wire [SLOTS*H*16-1:0]  win_in_z;
    wire [ SLOTS*H*2-1:0]  win_in_tick;
    wire [   SLOTS*H-1:0]  win_in_valid;
    wire [SLOTS*H*16-1:0]  win_mid_phi;
    wire [SLOTS*H*16-1:0]  win_mid_z;
    wire [ SLOTS*H*2-1:0]  win_mid_tick;
    wire [   SLOTS*H-1:0]  win_mid_valid;
    wire [SLOTS*H*16-1:0]  win_out_phi;
    wire [SLOTS*H*16-1:0]  win_out_z;
    wire [ SLOTS*H*2-1:0]  win_out_tick;
    wire [   SLOTS*H-1:0]  win_out_valid;
    wire [       3*16-1:0] rd_x;
    wire [       3*16-1:0] rd_y;
    wire [       3*16-1:0] rd_z;
    wire [       3*32-1:0] rd_word;
    wire [            7:0] rec_epoch;
    wire [           29:0] rec_bucket;
    wire [           31:0] rec_skipped;
    wire [           29:0] rec_seq;
    wire                   rec_adjacent;
    wire                   rec_lost;
    wire [        3*7-1:0] rec_taken;
    wire [       3*16-1:0] rec_drop;
    wire [         16-1:0] rec_unused;
    wire                   sq_take;
    wire                   sd_valid;
    wire [            1:0] sd_slot;

    ahs_tf_hit_store #(
        .H(H)
    ) u_store (
        .clk              (clk),
        .rst_n            (rst_n),
        .gh_valid         (gh_valid),
        .gh_layer         (gh_layer),
        .gh_x             (gh_x),
        .gh_y             (gh_y),
        .gh_z             (gh_z),
        .gh_phi           (gh_phi),
        .gh_word          (gh_word),
        .gh_unused        (gh_unused),
        .gs_start         (gs_start),
        .gs_start_epoch   (gs_start_epoch),
        .gs_start_bucket  (gs_start_bucket),
        .gs_start_skipped (gs_start_skipped),
        .gs_start_seq     (gs_start_seq),
        .gs_start_adjacent(gs_start_adjacent),
        .gs_commit        (gs_commit),
        .gs_commit_lost   (gs_commit_lost),
        .gs_discard       (gs_discard),
        .rx_idle          (rx_idle),
        .st_slots_free    (st_slots_free),
        .st_commit        (st_commit),
        .st_commit_taken  (st_commit_taken),
        .st_commit_drop   (st_commit_drop),
        .st_commit_unused (st_commit_unused),
        .st_slot_state    (st_slot_state),
        .core_idle        (core_idle),
        .sq_valid         (sq_valid),
        .sq_slot          (sq_slot),
        .sq_prev_slot     (sq_prev_slot),
        .sq_adjacent      (sq_adjacent),
        .sq_seeds_prev    (sq_seeds_prev),
        .sq_seeds_cur     (sq_seeds_cur),
        .sq_take          (sq_take),
        .win_in_phi       (win_in_phi),
        .win_in_z         (win_in_z),
        .win_in_tick      (win_in_tick),
        .win_in_valid     (win_in_valid),
        .win_mid_phi      (win_mid_phi),
        .win_mid_z        (win_mid_z),
        .win_mid_tick     (win_mid_tick),
        .win_mid_valid    (win_mid_valid),
        .win_out_phi      (win_out_phi),
        .win_out_z        (win_out_z),
        .win_out_tick     (win_out_tick),
        .win_out_valid    (win_out_valid),
        .sd_valid         (sd_valid),
        .sd_slot          (sd_slot),
        .scan_idle        (scan_idle),
        .enum_idle        (enum_idle),
        .rd_slot          (rd_slot),
        .rd_index         (rd_index),
        .rd_x             (rd_x),
        .rd_y             (rd_y),
        .rd_z             (rd_z),
        .rd_word          (rd_word),
        .rec_slot         (rec_slot),
        .rec_epoch        (rec_epoch),
        .rec_bucket       (rec_bucket),
        .rec_skipped      (rec_skipped),
        .rec_seq          (rec_seq),
        .rec_adjacent     (rec_adjacent),
        .rec_lost         (rec_lost),
        .rec_taken        (rec_taken),
        .rec_drop         (rec_drop),
        .rec_unused       (rec_unused)
    );

    // ------------------------------------------------------------------------
    // Steps taken and not ended, oldest first
    // ------------------------------------------------------------------------
    reg [1:0] step_slot_q    [0:SLOTS-1];
    reg [1:0] step_prev_q    [0:SLOTS-1];
    reg       step_adjacent_q[0:SLOTS-1];
    reg [2:0] steps_q;

    assign sq_take  = take_now;
    assign sd_valid = end_step_now;
    assign sd_slot  = step_slot_q[0];

    always @(*) begin
        if (take_now) begin
            assume (sq_valid && steps_q < SLOTS);
        end

        // With no step left, the scan is idle and its record FIFO empty,
        // so it takes the next step at once
        if (sq_valid && (steps_q == 3'd0)) begin
            assume (take_now);
        end
        if (end_step_now) begin
            assume (steps_q != 3'd0);
        end
        if (scan_idle && enum_idle) begin
            assume (steps_q == 3'd0 && !take_now);
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            steps_q <= 3'd0;
            for (s = 0; s < SLOTS; s = s + 1) begin
                step_slot_q[s]     <= 2'd0;
                step_prev_q[s]     <= 2'd0;
                step_adjacent_q[s] <= 1'b0;
            end
        end else begin
            if (end_step_now) begin
                for (s = 0; s < SLOTS - 1; s = s + 1) begin
                    step_slot_q[s]     <= step_slot_q[s+1];
                    step_prev_q[s]     <= step_prev_q[s+1];
                    step_adjacent_q[s] <= step_adjacent_q[s+1];
                end
            end
            if (take_now) begin
                step_slot_q[steps_q-{2'd0, end_step_now}]     <= sq_slot;
                step_prev_q[steps_q-{2'd0, end_step_now}]     <= sq_prev_slot;
                step_adjacent_q[steps_q-{2'd0, end_step_now}] <= sq_adjacent;
            end
            steps_q <= steps_q + {2'd0, take_now} - {2'd0, end_step_now};
        end
    end

    // ------------------------------------------------------------------------
    // Slots in use
    // ------------------------------------------------------------------------
    // A running step reads its slot and, when adjacent, the slot before it.
    // A step that ends now may still read both in this clock, which the
    // release at the edge allows. A slot that is loading or waiting for the
    // scan is used, and so is the slot before it when it is adjacent.
    reg [SLOTS-1:0] in_use;
    reg [      2:0] state;

    always @(*) begin
        in_use = {SLOTS{1'b0}};
        for (step = 0; step < SLOTS; step = step + 1) begin
            if ((step < steps_q) && !(step == 0 && end_step_now)) begin
                in_use[step_slot_q[step]] = 1'b1;
                if (step_adjacent_q[step]) begin
                    in_use[step_prev_q[step]] = 1'b1;
                end
            end
        end
        for (s = 0; s < SLOTS; s = s + 1) begin
            state = u_store.state_q[s];
            if ((state == SLOT_LOADING) || (state == SLOT_COMPLETE)) begin
                in_use[s] = 1'b1;
                if (u_store.adjacent_q[s]) begin
                    in_use[u_store.prev_slot_q[s]] = 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Quiet block
    // ------------------------------------------------------------------------
    // The store drops its pending marks after the receiver has been idle
    // for the geometry delay and one clock more, and frees a slot in the
    // clock after that.
    localparam [3:0] QUIET_CLOCKS = AHS_TF_GEOM_STAGES + 3;

    reg [3:0] quiet_q;

    wire quiet = !rx_open_q && (rx_q == 7'd0) && (geo1_q == 7'd0) && (geo2_q == 7'd0) && rx_idle
        && (steps_q == 3'd0) && !sq_valid && !take_now;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            quiet_q <= 4'd0;
        end else if (!quiet) begin
            quiet_q <= 4'd0;
        end else if (quiet_q != 4'hF) begin
            quiet_q <= quiet_q + 4'd1;
        end
    end

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg started_q = 1'b0;

    always @(posedge clk) begin
        started_q <= 1'b1;
    end

    always @(*) begin
        assume (rst_n == started_q);
    end

    // ------------------------------------------------------------------------
    // Slice open at the store, and the slot states that the steps explain
    // ------------------------------------------------------------------------
    reg         store_open_q;
    reg [  2:0] active_count;
    reg [  2:0] complete_count;
    reg [  2:0] loading_count;
    reg [SLOTS-1:0] held_by;
    reg         steps_ok;
    reg         chain_ok;

    // The slice state at the store, moved on by the events still in the
    // receiver register and the geometry stages, is that of the receiver.
    function open_after;
        input open;
        input [6:0] stage;
        begin
            open_after = stage[6] ? 1'b1 : (stage[4] || stage[3]) ? 1'b0 : open;
        end
    endfunction

    wire open_after_pipe = open_after(open_after(open_after(store_open_q, geo2_q), geo1_q), rx_q);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            store_open_q <= 1'b0;
        end else if (gs_start) begin
            store_open_q <= 1'b1;
        end else if (gs_commit || gs_discard) begin
            store_open_q <= 1'b0;
        end
    end

    always @(*) begin
        active_count   = 3'd0;
        complete_count = 3'd0;
        loading_count  = 3'd0;
        held_by        = {SLOTS{1'b0}};
        for (s = 0; s < SLOTS; s = s + 1) begin
            state = u_store.state_q[s];
            active_count   = active_count + {2'd0, state == SLOT_ACTIVE};
            complete_count = complete_count + {2'd0, state == SLOT_COMPLETE};
            loading_count  = loading_count + {2'd0, state == SLOT_LOADING};
            if (((state == SLOT_LOADING) || (state == SLOT_COMPLETE) || (state == SLOT_ACTIVE))
                && u_store.adjacent_q[s]) begin
                held_by[u_store.prev_slot_q[s]] = 1'b1;
            end
        end
        // each slot in use follows at most one adjacent successor
        chain_ok = 1'b1;
        for (s = 0; s < SLOTS; s = s + 1) begin
            state = u_store.state_q[s];
            if (((state == SLOT_LOADING) || (state == SLOT_COMPLETE) || (state == SLOT_ACTIVE))
                && u_store.adjacent_q[s]) begin
                chain_ok = chain_ok && (u_store.prev_slot_q[s] != s[1:0]);
                for (step = 0; step < SLOTS; step = step + 1) begin
                    if ((step != s) && u_store.adjacent_q[step] && (u_store.prev_slot_q[step] == u_store.prev_slot_q[s])
                        && ((u_store.state_q[step] == SLOT_LOADING) || (u_store.state_q[step] == SLOT_COMPLETE)
                            || (u_store.state_q[step] == SLOT_ACTIVE))) begin
                        chain_ok = 1'b0;
                    end
                end
            end
        end

        steps_ok = (active_count == steps_q);
        for (step = 0; step < SLOTS; step = step + 1) begin
            for (s = 0; s < step; s = s + 1) begin
                if (step < steps_q) begin
                    steps_ok = steps_ok && (step_slot_q[s] != step_slot_q[step]);
                end
            end
            if (step < steps_q) begin
                steps_ok = steps_ok && (u_store.state_q[step_slot_q[step]] == SLOT_ACTIVE)
                    && (step_adjacent_q[step] == u_store.adjacent_q[step_slot_q[step]])
                    && (step_prev_q[step] == u_store.prev_slot_q[step_slot_q[step]]);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(*) begin
        if (rst_n && started_q) begin
            for (s = 0; s < SLOTS; s = s + 1) begin
                assert (u_store.state_q[s] <= SLOT_DONE);
            end
            if (gs_start) begin
                assert (u_store.slot_free[u_store.alloc_slot]);
            end
            assert ((u_store.slot_release & in_use) == {SLOTS{1'b0}});
            assert (u_store.queue_count_q <= AHS_TF_QUEUE_DEPTH);

            // invariants that the ownership proof rests on
            assert (steps_ok);
            assert (chain_ok);

            // at most the last committed slot waits for its successor
            assert ((u_store.pending_q == {SLOTS{1'b0}}) || (u_store.pending_q == (4'b0001 << u_store.last_slot_q)));
            if (store_open_q) begin
                assert (u_store.pending_q == {SLOTS{1'b0}});
            end
            for (s = 0; s < SLOTS; s = s + 1) begin
                if (u_store.pending_q[s]) begin
                    assert (u_store.state_q[s] == SLOT_COMPLETE || u_store.state_q[s] == SLOT_ACTIVE
                        || u_store.state_q[s] == SLOT_DONE);
                end
            end
            assert (store_open_q == u_store.loading);
            assert (open_after_pipe == rx_open_q);
            assert (loading_count == {2'd0, store_open_q});
            assert ({1'b0, u_store.queue_count_q} == complete_count);
            assert (u_store.hold_q == held_by);
            if (u_store.queue_count_q != 0) begin
                assert (u_store.last_slot_q == u_store.queue_q[u_store.queue_count_q-1]);
            end else if (steps_q != 0) begin
                assert (u_store.last_slot_q == step_slot_q[steps_q-1]);
            end

            // steps in commit order, each adjacent one after the slot before
            for (step = 1; step < SLOTS; step = step + 1) begin
                if ((step < steps_q) && step_adjacent_q[step]) begin
                    assert (step_prev_q[step] == step_slot_q[step-1]);
                end
            end
            if ((steps_q != 0) && step_adjacent_q[0]) begin
                assert (u_store.state_q[step_prev_q[0]] == SLOT_DONE);
            end
            if ((u_store.queue_count_q != 0) && u_store.adjacent_q[u_store.queue_q[0]]) begin
                if (steps_q != 0) begin
                    assert (u_store.prev_slot_q[u_store.queue_q[0]] == step_slot_q[steps_q-1]);
                end else begin
                    assert (u_store.state_q[u_store.prev_slot_q[u_store.queue_q[0]]] == SLOT_DONE);
                end
            end
            if (store_open_q && u_store.adjacent_q[u_store.load_slot_q]) begin
                assert (u_store.prev_slot_q[u_store.load_slot_q] == u_store.last_slot_q);
            end
            for (step = 0; step < AHS_TF_QUEUE_DEPTH; step = step + 1) begin
                if ((step > 0) && (step < u_store.queue_count_q) && u_store.adjacent_q[u_store.queue_q[step]]) begin
                    assert (u_store.prev_slot_q[u_store.queue_q[step]] == u_store.queue_q[step-1]);
                end
                if (step < u_store.queue_count_q) begin
                    assert (u_store.state_q[u_store.queue_q[step]] == SLOT_COMPLETE);
                    for (s = 0; s < step; s = s + 1) begin
                        assert (u_store.queue_q[s] != u_store.queue_q[step]);
                    end
                end
            end
            for (s = 0; s < SLOTS; s = s + 1) begin
                if (held_by[s]) begin
                    assert (u_store.state_q[s] == SLOT_COMPLETE || u_store.state_q[s] == SLOT_ACTIVE
                        || u_store.state_q[s] == SLOT_DONE);
                end
            end
            if (quiet_q >= QUIET_CLOCKS) begin
                assert (st_slot_state == {2 * SLOTS{1'b0}});
            end
        end
    end

`ifdef TF_REACH
    // Every slot in use with three steps waiting, and a slot freed by each
    // release rule: done with no successor, its own step ending with none,
    // and the step after it ending
    reg [SLOTS-1:0] done_release;
    reg [SLOTS-1:0] own_release;
    reg [SLOTS-1:0] successor_release;

    always @(*) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
            done_release[s] = u_store.slot_release[s] && (u_store.state_q[s] == SLOT_DONE) && !(sd_valid && sd_slot == s[1:0]);
            own_release[s] = u_store.slot_release[s] && sd_valid && (sd_slot == s[1:0]);
            successor_release[s] = u_store.slot_release[s] && sd_valid && u_store.adjacent_q[sd_slot]
                && (u_store.prev_slot_q[sd_slot] == s[1:0]);
        end
        if (rst_n && started_q) begin
            cover ((u_store.queue_count_q == AHS_TF_QUEUE_DEPTH) && (steps_q == 3'd1));
            cover (|done_release);
            cover (|own_release);
            cover (|successor_release);
        end
    end
`endif

endmodule
