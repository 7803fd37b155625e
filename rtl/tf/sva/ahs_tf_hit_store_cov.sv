// ============================================================================
// ahs_tf_hit_store_cov.sv : slot state and release cover points
// ============================================================================
module ahs_tf_hit_store_cov #(
    parameter SLOTS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [3*SLOTS-1:0]   slot_states,
    input wire [  SLOTS-1:0]   slot_release,
    input wire [  SLOTS-1:0]   hold,
    input wire [  SLOTS-1:0]   adjacent,
    input wire [2*SLOTS-1:0]   prev_slots,
    input wire                 sd_valid,
    input wire [          1:0] sd_slot,
    input wire [          1:0] queue_count
);

    // verilog_format: off
    localparam [2:0] SLOT_FREE     = 3'd0;
    localparam [2:0] SLOT_LOADING  = 3'd1;
    localparam [2:0] SLOT_COMPLETE = 3'd2;
    localparam [2:0] SLOT_ACTIVE   = 3'd3;
    localparam [2:0] SLOT_DONE     = 3'd4;
    // verilog_format: on

    logic [2:0] now        [0:SLOTS-1];
    logic [2:0] was        [0:SLOTS-1];
    logic [SLOTS-1:0] by_done;
    logic [SLOTS-1:0] by_own_end;
    logic [SLOTS-1:0] by_successor;
    logic       all_used;
    integer     s;

    always_comb begin
        all_used = 1'b1;
        for (s = 0; s < SLOTS; s = s + 1) begin
            now[s]          = slot_states[3*s+:3];
            all_used        = all_used && (now[s] != SLOT_FREE);
            by_done[s]      = slot_release[s] && (now[s] == SLOT_DONE) && !hold[s];
            by_own_end[s]   = slot_release[s] && sd_valid && (sd_slot == s[1:0]) && !hold[s];
            by_successor[s] = slot_release[s] && sd_valid && adjacent[sd_slot] && (prev_slots[2*sd_slot+:2] == s[1:0]);
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (int k = 0; k < SLOTS; k++) was[k] <= SLOT_FREE;
        end else begin
            for (int k = 0; k < SLOTS; k++) was[k] <= now[k];
        end
    end

    // verilog_format: off
    // ------------------------------------------------------------------------
    // Release rules
    // ------------------------------------------------------------------------
    c_release_done :
    cover property (@(posedge clk) disable iff (!rst_n) by_done != '0);

    c_release_own_end :
    cover property (@(posedge clk) disable iff (!rst_n) by_own_end != '0);

    c_release_successor_end :
    cover property (@(posedge clk) disable iff (!rst_n) by_successor != '0);

    c_slots_all_used :
    cover property (@(posedge clk) disable iff (!rst_n) all_used);

    c_step_queue_full :
    cover property (@(posedge clk) disable iff (!rst_n) queue_count == 2'd3);

    // ------------------------------------------------------------------------
    // Slot transitions
    // ------------------------------------------------------------------------
    // slot 0
    c_slot0_alloc :
    cover property (@(posedge clk) disable iff (!rst_n) was[0] == SLOT_FREE && now[0] == SLOT_LOADING);

    c_slot0_commit :
    cover property (@(posedge clk) disable iff (!rst_n) was[0] == SLOT_LOADING && now[0] == SLOT_COMPLETE);

    c_slot0_commit_take :
    cover property (@(posedge clk) disable iff (!rst_n) was[0] == SLOT_LOADING && now[0] == SLOT_ACTIVE);

    c_slot0_discard :
    cover property (@(posedge clk) disable iff (!rst_n) was[0] == SLOT_LOADING && now[0] == SLOT_FREE);

    c_slot0_take :
    cover property (@(posedge clk) disable iff (!rst_n) was[0] == SLOT_COMPLETE && now[0] == SLOT_ACTIVE);

    c_slot0_end :
    cover property (@(posedge clk) disable iff (!rst_n) was[0] == SLOT_ACTIVE && now[0] == SLOT_DONE);

    c_slot0_end_free :
    cover property (@(posedge clk) disable iff (!rst_n) was[0] == SLOT_ACTIVE && now[0] == SLOT_FREE);

    c_slot0_release :
    cover property (@(posedge clk) disable iff (!rst_n) was[0] == SLOT_DONE && now[0] == SLOT_FREE);

    // slot 1
    c_slot1_alloc :
    cover property (@(posedge clk) disable iff (!rst_n) was[1] == SLOT_FREE && now[1] == SLOT_LOADING);

    c_slot1_commit :
    cover property (@(posedge clk) disable iff (!rst_n) was[1] == SLOT_LOADING && now[1] == SLOT_COMPLETE);

    c_slot1_commit_take :
    cover property (@(posedge clk) disable iff (!rst_n) was[1] == SLOT_LOADING && now[1] == SLOT_ACTIVE);

    c_slot1_discard :
    cover property (@(posedge clk) disable iff (!rst_n) was[1] == SLOT_LOADING && now[1] == SLOT_FREE);

    c_slot1_take :
    cover property (@(posedge clk) disable iff (!rst_n) was[1] == SLOT_COMPLETE && now[1] == SLOT_ACTIVE);

    c_slot1_end :
    cover property (@(posedge clk) disable iff (!rst_n) was[1] == SLOT_ACTIVE && now[1] == SLOT_DONE);

    c_slot1_end_free :
    cover property (@(posedge clk) disable iff (!rst_n) was[1] == SLOT_ACTIVE && now[1] == SLOT_FREE);

    c_slot1_release :
    cover property (@(posedge clk) disable iff (!rst_n) was[1] == SLOT_DONE && now[1] == SLOT_FREE);

    // slot 2
    c_slot2_alloc :
    cover property (@(posedge clk) disable iff (!rst_n) was[2] == SLOT_FREE && now[2] == SLOT_LOADING);

    c_slot2_commit :
    cover property (@(posedge clk) disable iff (!rst_n) was[2] == SLOT_LOADING && now[2] == SLOT_COMPLETE);

    c_slot2_commit_take :
    cover property (@(posedge clk) disable iff (!rst_n) was[2] == SLOT_LOADING && now[2] == SLOT_ACTIVE);

    c_slot2_discard :
    cover property (@(posedge clk) disable iff (!rst_n) was[2] == SLOT_LOADING && now[2] == SLOT_FREE);

    c_slot2_take :
    cover property (@(posedge clk) disable iff (!rst_n) was[2] == SLOT_COMPLETE && now[2] == SLOT_ACTIVE);

    c_slot2_end :
    cover property (@(posedge clk) disable iff (!rst_n) was[2] == SLOT_ACTIVE && now[2] == SLOT_DONE);

    c_slot2_end_free :
    cover property (@(posedge clk) disable iff (!rst_n) was[2] == SLOT_ACTIVE && now[2] == SLOT_FREE);

    c_slot2_release :
    cover property (@(posedge clk) disable iff (!rst_n) was[2] == SLOT_DONE && now[2] == SLOT_FREE);

    // slot 3
    c_slot3_alloc :
    cover property (@(posedge clk) disable iff (!rst_n) was[3] == SLOT_FREE && now[3] == SLOT_LOADING);

    c_slot3_commit :
    cover property (@(posedge clk) disable iff (!rst_n) was[3] == SLOT_LOADING && now[3] == SLOT_COMPLETE);

    c_slot3_commit_take :
    cover property (@(posedge clk) disable iff (!rst_n) was[3] == SLOT_LOADING && now[3] == SLOT_ACTIVE);

    c_slot3_discard :
    cover property (@(posedge clk) disable iff (!rst_n) was[3] == SLOT_LOADING && now[3] == SLOT_FREE);

    c_slot3_take :
    cover property (@(posedge clk) disable iff (!rst_n) was[3] == SLOT_COMPLETE && now[3] == SLOT_ACTIVE);

    c_slot3_end :
    cover property (@(posedge clk) disable iff (!rst_n) was[3] == SLOT_ACTIVE && now[3] == SLOT_DONE);

    c_slot3_end_free :
    cover property (@(posedge clk) disable iff (!rst_n) was[3] == SLOT_ACTIVE && now[3] == SLOT_FREE);

    c_slot3_release :
    cover property (@(posedge clk) disable iff (!rst_n) was[3] == SLOT_DONE && now[3] == SLOT_FREE);
    // verilog_format: on

endmodule

bind ahs_tf_hit_store ahs_tf_hit_store_cov #(
    .SLOTS(SLOTS)
) u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_states ({state_q[3], state_q[2], state_q[1], state_q[0]}),
    .slot_release(slot_release),
    .hold        (hold_q),
    .adjacent    (adjacent_q),
    .prev_slots  ({prev_slot_q[3], prev_slot_q[2], prev_slot_q[1], prev_slot_q[0]}),
    .sd_valid    (sd_valid),
    .sd_slot     (sd_slot),
    .queue_count (queue_count_q)
);
