// ============================================================================
// ahs_tf_hit_store_chk.sv : hit store assertions
// ============================================================================
module ahs_tf_hit_store_chk #(
    parameter H = 32
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [                1:0] gh_valid,
    input wire [                1:0] gh_unused,
    input wire                       gs_start,
    input wire                       gs_commit,
    input wire                       gs_discard,
    input wire [                2:0] st_slots_free,
    input wire                       st_commit,
    input wire [               20:0] st_commit_taken,
    input wire [                7:0] st_slot_state,
    input wire                       core_idle,
    input wire                       sq_valid,
    input wire [                1:0] sq_slot,
    input wire [                1:0] sq_prev_slot,
    input wire                       sq_adjacent,
    input wire                       sq_take,
    input wire                       sd_valid,
    input wire [                1:0] sd_slot,
    input wire                       scan_idle,
    input wire                       enum_idle,
    input wire [               11:0] slot_states,
    input wire [                3:0] slot_release,
    input wire [                1:0] queue_count,
    input wire                       commit_now,
    input wire [                1:0] load_slot,
    input wire                       loading,
    input wire                       drained,
    input wire                       alloc_free,
    input wire [            3*H-1:0] next_entries,
    input wire [3*($clog2(H)+1)-1:0] fills
);

    // verilog_format: off
    localparam [2:0] SLOT_LOADING  = 3'd1;
    localparam [2:0] SLOT_COMPLETE = 3'd2;
    localparam [2:0] SLOT_ACTIVE   = 3'd3;
    localparam [2:0] SLOT_DONE     = 3'd4;
    localparam       SLOTS         = 4;
    localparam       QUEUE_DEPTH   = 3;
    localparam integer H_I         = H;
    localparam [6:0] TAKEN_MAX     = H_I[6:0];
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    // Checks start one cycle after reset ends
    reg     armed_q;
    reg     active_q;
    wire    checking;
    integer s;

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

    // Steps taken by the scan and not yet ended, with the slots they read.
    // Steps end in the order they are taken, and up to four can be open
    // when non-adjacent steps wait for output credits.
    reg [2:0] step_slot_q[0:SLOTS-1];
    reg [2:0] step_prev_q[0:SLOTS-1];
    reg [2:0] steps_q;
    reg [2:0] step_slot_next[0:SLOTS-1];
    reg [2:0] step_prev_next[0:SLOTS-1];
    reg [3:0] read_by_step;
    reg [2:0] steps_after_end;

    // A slot code 3'b100 marks no slot

    always @(*) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
            step_slot_next[s] = step_slot_q[s];
            step_prev_next[s] = step_prev_q[s];
        end
        steps_after_end = steps_q;
        if (sd_valid) begin
            for (s = 0; s < SLOTS - 1; s = s + 1) begin
                step_slot_next[s] = step_slot_q[s+1];
                step_prev_next[s] = step_prev_q[s+1];
            end
            step_slot_next[SLOTS-1] = 3'b100;
            step_prev_next[SLOTS-1] = 3'b100;
            steps_after_end         = steps_q - 3'd1;
        end
        if (sq_take && steps_after_end < SLOTS) begin
            step_slot_next[steps_after_end[1:0]] = {1'b0, sq_slot};
            step_prev_next[steps_after_end[1:0]] = sq_adjacent ? {1'b0, sq_prev_slot} : 3'b100;
        end
    end

    // Slots that steps still read after this edge
    always @(*) begin
        read_by_step = 4'b0000;
        for (s = 0; s < SLOTS; s = s + 1) begin
            if (s < {29'd0, steps_after_end} + {31'd0, sq_take}) begin
                read_by_step[step_slot_next[s][1:0]] = 1'b1;
                if (!step_prev_next[s][2]) begin
                    read_by_step[step_prev_next[s][1:0]] = 1'b1;
                end
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (s = 0; s < SLOTS; s = s + 1) begin
                step_slot_q[s] <= 3'b100;
                step_prev_q[s] <= 3'b100;
            end
            steps_q <= 3'd0;
        end else begin
            for (s = 0; s < SLOTS; s = s + 1) begin
                step_slot_q[s] <= step_slot_next[s];
                step_prev_q[s] <= step_prev_next[s];
            end
            steps_q <= steps_after_end + {2'b00, sq_take};
        end
    end

    // Committed slots in commit order, each to be taken exactly once
    reg [1:0] order_q[0:SLOTS-1];
    reg [2:0] order_count_q;
    reg [1:0] order_next[0:SLOTS-1];
    reg [2:0] order_after_take;

    always @(*) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
            order_next[s] = order_q[s];
        end
        order_after_take = order_count_q;
        if (sq_take && order_count_q != 3'd0) begin
            for (s = 0; s < SLOTS - 1; s = s + 1) begin
                order_next[s] = order_q[s+1];
            end
            order_after_take = order_count_q - 3'd1;
        end
        if (commit_now && !(sq_take && order_count_q == 3'd0) && order_after_take < SLOTS) begin
            order_next[order_after_take[1:0]] = load_slot;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (s = 0; s < SLOTS; s = s + 1) begin
                order_q[s] <= 2'd0;
            end
            order_count_q <= 3'd0;
        end else begin
            for (s = 0; s < SLOTS; s = s + 1) begin
                order_q[s] <= order_next[s];
            end
            if (commit_now && !(sq_take && order_count_q == 3'd0)) begin
                order_count_q <= order_after_take + 3'd1;
            end else begin
                order_count_q <= order_after_take;
            end
        end
    end

    wire [1:0] order_head = (order_count_q == 3'd0) ? load_slot : order_q[0];

    wire [3:0] slot_done = {
        slot_states[11:9] == SLOT_DONE,
        slot_states[8:6] == SLOT_DONE,
        slot_states[5:3] == SLOT_DONE,
        slot_states[2:0] == SLOT_DONE
    };
    wire [3:0] slot_ending = sd_valid ? (4'b0001 << sd_slot) : 4'b0000;
    wire [2:0] state_taken = slot_states[3*sq_slot+:3];
    wire [2:0] state_prev = slot_states[3*sq_prev_slot+:3];
    wire [2:0] state_ended = slot_states[3*sd_slot+:3];
    wire prev_in_use = (state_prev == SLOT_ACTIVE) || (state_prev == SLOT_DONE);
    wire units_quiet = drained && scan_idle && enum_idle && !sq_valid && !loading;
    wire [1:0] events = {1'b0, gs_start} + {1'b0, gs_commit} + {1'b0, gs_discard};
    wire [6:0] taken_in = st_commit_taken[6:0];
    wire [6:0] taken_mid = st_commit_taken[13:7];
    wire [6:0] taken_out = st_commit_taken[20:14];

    // One-hot entry pointer of each layer against its fill count
    localparam FILL_W = $clog2(H) + 1;

    reg     [2:0] pointer_ok;
    integer       layer;

    always @(*) begin
        for (layer = 0; layer < 3; layer = layer + 1) begin
            if (fills[FILL_W*layer+:FILL_W] >= TAKEN_MAX[FILL_W-1:0]) begin
                pointer_ok[layer] = (next_entries[H*layer+:H] == {H{1'b0}});
            end else begin
                pointer_ok[layer] = (next_entries[H*layer+:H] == ({{(H - 1) {1'b0}}, 1'b1} << fills[FILL_W*layer+:FILL_W]));
            end
        end
    end

    // ------------------------------------------------------------------------
    // Slice events from the geometry lanes
    // ------------------------------------------------------------------------
    a_start_with_free_slot :
    assert property (@(posedge clk) disable iff (!checking) gs_start |-> alloc_free);

    a_one_event_per_clock :
    assert property (@(posedge clk) disable iff (!checking)
        events <= 2'd1 && (events == 2'd0 || (gh_valid == 2'b00 && gh_unused == 2'b00)));

    a_end_while_loading :
    assert property (@(posedge clk) disable iff (!checking) gs_commit || gs_discard |-> loading);

    a_hits_while_loading :
    assert property (@(posedge clk) disable iff (!checking) gh_valid != 2'b00 |-> loading);

    a_entry_pointer :
    assert property (@(posedge clk) disable iff (!checking) pointer_ok == 3'b111);

    a_taken_bound :
    assert property (@(posedge clk) disable iff (!checking)
        st_commit |-> taken_in <= TAKEN_MAX && taken_mid <= TAKEN_MAX && taken_out <= TAKEN_MAX);

    // ------------------------------------------------------------------------
    // Slot ownership
    // ------------------------------------------------------------------------
    a_take_complete_slot :
    assert property (@(posedge clk) disable iff (!checking)
        sq_take |-> sq_valid && (state_taken == SLOT_COMPLETE || (state_taken == SLOT_LOADING && gs_commit)));

    a_take_keeps_previous :
    assert property (@(posedge clk) disable iff (!checking) sq_take && sq_adjacent |-> prev_in_use);

    a_end_of_running_step :
    assert property (@(posedge clk) disable iff (!checking)
        sd_valid |-> steps_q != 3'd0 && {1'b0, sd_slot} == step_slot_q[0] && state_ended == SLOT_ACTIVE);

    a_open_steps_bound :
    assert property (@(posedge clk) disable iff (!checking) steps_q <= SLOTS);

    a_no_release_while_read :
    assert property (@(posedge clk) disable iff (!checking) (slot_release & read_by_step) == 4'b0000);

    a_release_after_step :
    assert property (@(posedge clk) disable iff (!checking) (slot_release & ~(slot_done | slot_ending)) == 4'b0000);

    // ------------------------------------------------------------------------
    // Step queue
    // ------------------------------------------------------------------------
    a_queue_never_overflows :
    assert property (@(posedge clk) disable iff (!checking)
        queue_count <= QUEUE_DEPTH && !(commit_now && !sq_take && queue_count == QUEUE_DEPTH));

    a_queue_matches_commits :
    assert property (@(posedge clk) disable iff (!checking) {1'b0, queue_count} == order_count_q);

    a_take_in_commit_order :
    assert property (@(posedge clk) disable iff (!checking) sq_take |-> sq_slot == order_head);

    // Every slot is free once the receiver has drained and the step units
    // have nothing left
    a_no_slot_leak :
    assert property (@(posedge clk) disable iff (!checking) units_quiet [* 3] |-> st_slot_state == 8'd0);

    a_idle_slots_free :
    assert property (@(posedge clk) disable iff (!checking) core_idle |-> st_slot_state == 8'd0);

endmodule

bind ahs_tf_hit_store ahs_tf_hit_store_chk #(
    .H(H)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .gh_valid       (gh_valid),
    .gh_unused      (gh_unused),
    .gs_start       (gs_start),
    .gs_commit      (gs_commit),
    .gs_discard     (gs_discard),
    .st_slots_free  (st_slots_free),
    .st_commit      (st_commit),
    .st_commit_taken(st_commit_taken),
    .st_slot_state  (st_slot_state),
    .core_idle      (core_idle),
    .sq_valid       (sq_valid),
    .sq_slot        (sq_slot),
    .sq_prev_slot   (sq_prev_slot),
    .sq_adjacent    (sq_adjacent),
    .sq_take        (sq_take),
    .sd_valid       (sd_valid),
    .sd_slot        (sd_slot),
    .scan_idle      (scan_idle),
    .enum_idle      (enum_idle),
    .slot_states    ({state_q[3], state_q[2], state_q[1], state_q[0]}),
    .slot_release   (slot_release),
    .queue_count    (queue_count_q),
    .commit_now     (commit_now),
    .load_slot      (load_slot_q),
    .loading        (loading),
    .drained        (drained),
    .alloc_free     (slot_free[alloc_slot]),
    .next_entries   ({next_entry_q[2], next_entry_q[1], next_entry_q[0]}),
    .fills          ({fill_q[2], fill_q[1], fill_q[0]})
);
