// ============================================================================
// ahs_tf_hit_store.v : bucket slots of window fields and hit entries
// ============================================================================
module ahs_tf_hit_store #(
    parameter H = 32
) (
    input wire clk,
    input wire rst_n,

    // hits from the geometry lanes
    input wire [   2-1:0] gh_valid,
    input wire [ 2*2-1:0] gh_layer,
    input wire [2*16-1:0] gh_x,
    input wire [2*16-1:0] gh_y,
    input wire [2*16-1:0] gh_z,
    input wire [2*16-1:0] gh_phi,
    input wire [2*32-1:0] gh_word,
    input wire [   2-1:0] gh_unused,

    // slice events
    input wire        gs_start,
    input wire [ 7:0] gs_start_epoch,
    input wire [29:0] gs_start_bucket,
    input wire [31:0] gs_start_skipped,
    input wire [29:0] gs_start_seq,
    input wire        gs_start_adjacent,
    input wire        gs_commit,
    input wire        gs_commit_lost,
    input wire        gs_discard,
    input wire        rx_idle,

    // slot status and slice counts
    output wire [     2:0] st_slots_free,
    output reg             st_commit,
    output reg  [ 3*7-1:0] st_commit_taken,
    output reg  [3*16-1:0] st_commit_drop,
    output reg  [  16-1:0] st_commit_unused,
    output reg  [     7:0] st_slot_state,
    output wire            core_idle,

    // step queue to the seed scan
    output wire               sq_valid,
    output wire [        1:0] sq_slot,
    output wire [        1:0] sq_prev_slot,
    output wire               sq_adjacent,
    output wire [$clog2(H):0] sq_seeds_prev,
    output wire [$clog2(H):0] sq_seeds_cur,
    input  wire               sq_take,

    // window fields, entry e of slot s at position s * H + e
    output wire [4*H*16-1:0] win_in_phi,
    output wire [4*H*16-1:0] win_in_z,
    output wire [ 4*H*2-1:0] win_in_tick,
    output wire [   4*H-1:0] win_in_valid,
    output wire [4*H*16-1:0] win_mid_phi,
    output wire [4*H*16-1:0] win_mid_z,
    output wire [ 4*H*2-1:0] win_mid_tick,
    output wire [   4*H-1:0] win_mid_valid,
    output wire [4*H*16-1:0] win_out_phi,
    output wire [4*H*16-1:0] win_out_z,
    output wire [ 4*H*2-1:0] win_out_tick,
    output wire [   4*H-1:0] win_out_valid,

    // step end from the enumerator
    input wire       sd_valid,
    input wire [1:0] sd_slot,
    input wire       scan_idle,
    input wire       enum_idle,

    // entry reads, inner in the low slice
    input  wire [        3*2-1:0] rd_slot,
    input  wire [3*$clog2(H)-1:0] rd_index,
    output wire [       3*16-1:0] rd_x,
    output wire [       3*16-1:0] rd_y,
    output wire [       3*16-1:0] rd_z,
    output wire [       3*32-1:0] rd_word,

    // step record reads
    input  wire [     1:0] rec_slot,
    output wire [     7:0] rec_epoch,
    output wire [    29:0] rec_bucket,
    output wire [    31:0] rec_skipped,
    output wire [    29:0] rec_seq,
    output wire            rec_adjacent,
    output wire            rec_lost,
    output wire [ 3*7-1:0] rec_taken,
    output wire [3*16-1:0] rec_drop,
    output wire [  16-1:0] rec_unused
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Sizes and codes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam SLOTS     = AHS_TF_SLOTS;
    localparam QUEUE_W   = $clog2(AHS_TF_QUEUE_DEPTH + 1);
    localparam LAYERS    = 3;
    localparam INDEX_W   = $clog2(H);
    localparam FILL_W    = INDEX_W + 1;
    localparam ROW_W     = INDEX_W - 1;
    localparam HIT_W     = AHS_TF_WORD_W - AHS_TF_HIT_KEEP_LSB;
    localparam ENTRY_W   = HIT_W + 3 * AHS_TF_COORD_W;
    localparam WIN_W     = AHS_TF_PHI_W + AHS_TF_COORD_W + AHS_TF_TICK_W;

    localparam integer      H_I       = H;
    localparam [FILL_W-1:0] FILL_FULL = H_I[FILL_W-1:0];

    localparam [2:0] SLOT_FREE     = 3'd0;
    localparam [2:0] SLOT_LOADING  = 3'd1;
    localparam [2:0] SLOT_COMPLETE = 3'd2;
    localparam [2:0] SLOT_ACTIVE   = 3'd3;
    localparam [2:0] SLOT_DONE     = 3'd4;

    localparam [QUEUE_W-1:0] QUEUE_EMPTY = {QUEUE_W{1'b0}};

    localparam DRAIN_CLOCKS = AHS_TF_GEOM_STAGES + 1;
    // verilog_format: on

    integer s;
    integer l;
    genvar gl;
    genvar gs;
    genvar ge;

    // ------------------------------------------------------------------------
    // Slot states
    // ------------------------------------------------------------------------
    function [1:0] next_slot;
        input [1:0] slot;
        begin
            next_slot = slot + 2'd1;
        end
    endfunction

    // slice counts
    reg  [      FILL_W-1:0] fill_q         [0:LAYERS-1];
    reg  [            15:0] drop_q         [0:LAYERS-1];
    reg  [            15:0] unused_q;

    // step records
    reg  [             7:0] epoch_q        [ 0:SLOTS-1];
    reg  [            29:0] bucket_q       [ 0:SLOTS-1];
    reg  [            31:0] skipped_q      [ 0:SLOTS-1];
    reg  [            29:0] seq_q          [ 0:SLOTS-1];
    reg  [       SLOTS-1:0] adjacent_q;
    reg  [             1:0] prev_slot_q    [ 0:SLOTS-1];
    reg  [       SLOTS-1:0] lost_q;
    reg  [    3*FILL_W-1:0] taken_q        [ 0:SLOTS-1];
    reg  [        3*16-1:0] drops_q        [ 0:SLOTS-1];
    reg  [            15:0] unused_rec_q   [ 0:SLOTS-1];

    reg  [             2:0] state_q        [ 0:SLOTS-1];
    reg  [       SLOTS-1:0] hold_q;
    reg  [       SLOTS-1:0] pending_q;
    reg  [             1:0] load_slot_q;
    reg  [             1:0] last_slot_q;
    reg  [             1:0] alloc_hint_q;
    reg  [DRAIN_CLOCKS-1:0] idle_history_q;

    wire [       SLOTS-1:0] slot_free;
    wire [       SLOTS-1:0] slot_release;
    reg  [             1:0] alloc_slot;
    wire                    loading;
    wire                    drained;
    wire                    start_adjacent;

    generate
        for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot_flags
            assign slot_free[gs] = (state_q[gs] == SLOT_FREE);
            localparam [1:0] SLOT = gs;

            // Freed at this edge: a finished step that no successor reads,
            // a step ending now with none, or the slot of B - 1 when step B
            // ends
            assign slot_release[gs] = !pending_q[gs] && (((state_q[gs] == SLOT_DONE) && !hold_q[gs])
                || (sd_valid && (sd_slot == SLOT) && !hold_q[gs])
                || (sd_valid && adjacent_q[sd_slot] && (prev_slot_q[sd_slot] == SLOT)));
        end
    endgenerate

    // First free slot from the hint on, so slots are used in turn
    always @(*) begin
        alloc_slot = alloc_hint_q + 2'd3;
        if (slot_free[alloc_hint_q]) begin
            alloc_slot = alloc_hint_q;
        end else if (slot_free[alloc_hint_q+2'd1]) begin
            alloc_slot = alloc_hint_q + 2'd1;
        end else if (slot_free[alloc_hint_q+2'd2]) begin
            alloc_slot = alloc_hint_q + 2'd2;
        end
    end

    // A slot freed at this edge counts as free, because a start that the
    // receiver issues now reaches the store only after the geometry stages
    wire [SLOTS-1:0] slot_open = slot_free | slot_release;
    reg  [      2:0] free_count;

    always @(*) begin
        free_count = 3'd0;
        for (s = 0; s < SLOTS; s = s + 1) begin
            free_count = free_count + {2'b00, slot_open[s]};
        end
    end

    assign st_slots_free  = free_count;
    assign loading        = (state_q[load_slot_q] == SLOT_LOADING);
    assign drained        = &idle_history_q;
    assign start_adjacent = gs_start_adjacent && pending_q[last_slot_q];

    // A step whose successor has not started yet keeps its slot pending.
    // Once the receiver has been idle longer than the geometry delay, no
    // adjacent successor can still arrive, so the pending marks are dropped.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            idle_history_q <= {DRAIN_CLOCKS{1'b0}};
        end else begin
            idle_history_q <= {idle_history_q[DRAIN_CLOCKS-2:0], rx_idle};
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (s = 0; s < SLOTS; s = s + 1) begin
                state_q[s] <= SLOT_FREE;
            end
            hold_q       <= {SLOTS{1'b0}};
            pending_q    <= {SLOTS{1'b0}};
            load_slot_q  <= 2'd0;
            last_slot_q  <= 2'd0;
            alloc_hint_q <= 2'd0;
        end else begin
            // slice start, end and discard
            if (gs_start) begin
                state_q[alloc_slot] <= SLOT_LOADING;
                load_slot_q         <= alloc_slot;
                alloc_hint_q        <= next_slot(alloc_slot);
                pending_q           <= {SLOTS{1'b0}};
                if (start_adjacent) begin
                    hold_q[last_slot_q] <= 1'b1;
                end
            end

            if (gs_commit && loading) begin
                state_q[load_slot_q]   <= SLOT_COMPLETE;
                pending_q[load_slot_q] <= 1'b1;
                last_slot_q            <= load_slot_q;
            end

            if (gs_discard && loading) begin
                state_q[load_slot_q] <= SLOT_FREE;
                if (adjacent_q[load_slot_q]) begin
                    hold_q[prev_slot_q[load_slot_q]] <= 1'b0;
                end
            end

            // step start and end
            if (sq_take) begin
                state_q[sq_slot] <= SLOT_ACTIVE;
            end

            if (sd_valid) begin
                state_q[sd_slot] <= SLOT_DONE;
                if (adjacent_q[sd_slot]) begin
                    hold_q[prev_slot_q[sd_slot]] <= 1'b0;
                end
            end

            if (drained) begin
                pending_q <= {SLOTS{1'b0}};
            end

            // release, after the step end that it may follow
            for (s = 0; s < SLOTS; s = s + 1) begin
                if (slot_release[s]) begin
                    state_q[s] <= SLOT_FREE;
                end
            end
        end
    end

    // Slot codes for STATUS, in the clock of the state itself so that idle
    // and free slots read together
    always @(*) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
            case (state_q[s])
                SLOT_FREE:     st_slot_state[2*s+:2] = 2'd0;
                SLOT_LOADING:  st_slot_state[2*s+:2] = 2'd1;
                SLOT_COMPLETE: st_slot_state[2*s+:2] = 2'd2;
                default:       st_slot_state[2*s+:2] = 2'd3;
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Step queue, committed slots in order
    // ------------------------------------------------------------------------
    // A slice that ends while the queue is empty is offered at once, and the
    // scan may take it in the clock of its end.
    reg  [        1:0] queue_q       [0:AHS_TF_QUEUE_DEPTH-1];
    reg  [QUEUE_W-1:0] queue_count_q;
    wire               commit_now;
    wire               queue_empty;
    wire [        1:0] head_slot;

    assign commit_now = gs_commit && loading;
    assign queue_empty = (queue_count_q == QUEUE_EMPTY);
    assign head_slot = queue_empty ? load_slot_q : queue_q[0];
    assign sq_valid = !queue_empty || commit_now;
    assign sq_slot = head_slot;
    assign sq_prev_slot = prev_slot_q[head_slot];
    assign sq_adjacent = adjacent_q[head_slot];
    assign sq_seeds_cur = queue_empty ? fill_q[1] : taken_q[head_slot][2*FILL_W-1:FILL_W];
    assign sq_seeds_prev = adjacent_q[head_slot] ? taken_q[prev_slot_q[head_slot]][2*FILL_W-1:FILL_W]
                                                 : {FILL_W{1'b0}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (s = 0; s < AHS_TF_QUEUE_DEPTH; s = s + 1) begin
                queue_q[s] <= 2'd0;
            end
            queue_count_q <= QUEUE_EMPTY;
        end else begin
            if (sq_take && !queue_empty) begin
                for (s = 0; s < AHS_TF_QUEUE_DEPTH - 1; s = s + 1) begin
                    queue_q[s] <= queue_q[s+1];
                end
            end
            if (commit_now && !(sq_take && queue_empty)) begin
                queue_q[queue_count_q-{{(QUEUE_W-1) {1'b0}}, sq_take}] <= load_slot_q;
            end
            queue_count_q <= queue_count_q + {{(QUEUE_W - 1) {1'b0}}, commit_now}
                - {{(QUEUE_W - 1) {1'b0}}, sq_take};
        end
    end

    // ------------------------------------------------------------------------
    // Slice counts and step records
    // ------------------------------------------------------------------------

    reg [LAYERS-1:0] lane0_take;
    reg [LAYERS-1:0] lane1_take;
    reg [LAYERS-1:0] lane0_drop;
    reg [LAYERS-1:0] lane1_drop;
    reg [INDEX_W-1:0] lane0_index[0:LAYERS-1];
    reg [INDEX_W-1:0] lane1_index[0:LAYERS-1];
    reg [FILL_W-1:0] fill_next[0:LAYERS-1];
    reg [FILL_W-1:0] lane1_fill;
    wire [1:0] lane_layer0;
    wire [1:0] lane_layer1;
    wire [1:0] unused_step;

    // Bits 4:0 of a hit word carry nothing the track finder reads
    wire unused_word_bits = ^{gh_word[32+:AHS_TF_HIT_KEEP_LSB], gh_word[0+:AHS_TF_HIT_KEEP_LSB]};

    assign lane_layer0 = gh_layer[1:0];
    assign lane_layer1 = gh_layer[3:2];
    assign unused_step = {1'b0, gh_unused[0]} + {1'b0, gh_unused[1]};

    // Entry index of each lane. Lane 1 follows lane 0 in slice order, so
    // two hits of one layer get consecutive indices and different banks.
    always @(*) begin
        for (l = 0; l < LAYERS; l = l + 1) begin
            lane0_take[l]  = 1'b0;
            lane1_take[l]  = 1'b0;
            lane0_drop[l]  = 1'b0;
            lane1_drop[l]  = 1'b0;
            lane0_index[l] = fill_q[l][INDEX_W-1:0];
            lane1_fill     = fill_q[l];
            if (loading && gh_valid[0] && (lane_layer0 == l[1:0] + 2'd1)) begin
                if (fill_q[l] != FILL_FULL) begin
                    lane0_take[l] = 1'b1;
                    lane1_fill    = fill_q[l] + 1'b1;
                end else begin
                    lane0_drop[l] = 1'b1;
                end
            end
            lane1_index[l] = lane1_fill[INDEX_W-1:0];
            if (loading && gh_valid[1] && (lane_layer1 == l[1:0] + 2'd1)) begin
                if (lane1_fill != FILL_FULL) begin
                    lane1_take[l] = 1'b1;
                end else begin
                    lane1_drop[l] = 1'b1;
                end
            end
            fill_next[l] = fill_q[l] + {{(FILL_W - 1) {1'b0}}, lane0_take[l]}
                + {{(FILL_W - 1) {1'b0}}, lane1_take[l]};
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (l = 0; l < LAYERS; l = l + 1) begin
                fill_q[l] <= {FILL_W{1'b0}};
                drop_q[l] <= 16'd0;
            end
            unused_q <= 16'd0;
        end else if (gs_start) begin
            for (l = 0; l < LAYERS; l = l + 1) begin
                fill_q[l] <= {FILL_W{1'b0}};
                drop_q[l] <= 16'd0;
            end
            unused_q <= 16'd0;
        end else begin
            for (l = 0; l < LAYERS; l = l + 1) begin
                fill_q[l] <= fill_next[l];
                drop_q[l] <= add_saturate(drop_q[l], {1'b0, lane0_drop[l]} + {1'b0, lane1_drop[l]});
            end
            if (loading) begin
                unused_q <= add_saturate(unused_q, unused_step);
            end
        end
    end

    function [15:0] add_saturate;
        input [15:0] count;
        input [1:0] step;
        reg [16:0] sum;
        begin
            sum          = {1'b0, count} + {15'd0, step};
            add_saturate = sum[16] ? 16'hFFFF : sum[15:0];
        end
    endfunction

    // Step records
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (s = 0; s < SLOTS; s = s + 1) begin
                epoch_q[s]      <= 8'd0;
                bucket_q[s]     <= 30'd0;
                skipped_q[s]    <= 32'd0;
                seq_q[s]        <= 30'd0;
                prev_slot_q[s]  <= 2'd0;
                taken_q[s]      <= {3 * FILL_W{1'b0}};
                drops_q[s]      <= 48'd0;
                unused_rec_q[s] <= 16'd0;
            end
            adjacent_q <= {SLOTS{1'b0}};
            lost_q     <= {SLOTS{1'b0}};
        end else begin
            if (gs_start) begin
                epoch_q[alloc_slot]     <= gs_start_epoch;
                bucket_q[alloc_slot]    <= gs_start_bucket;
                skipped_q[alloc_slot]   <= gs_start_skipped;
                seq_q[alloc_slot]       <= gs_start_seq;
                adjacent_q[alloc_slot]  <= start_adjacent;
                prev_slot_q[alloc_slot] <= last_slot_q;
            end
            if (gs_commit && loading) begin
                lost_q[load_slot_q]       <= gs_commit_lost;
                taken_q[load_slot_q]      <= {fill_q[2], fill_q[1], fill_q[0]};
                drops_q[load_slot_q]      <= {drop_q[2], drop_q[1], drop_q[0]};
                unused_rec_q[load_slot_q] <= unused_q;
            end
        end
    end

    // Counts of the slice, one clock after its end
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            st_commit        <= 1'b0;
            st_commit_taken  <= {3 * 7{1'b0}};
            st_commit_drop   <= {3 * 16{1'b0}};
            st_commit_unused <= 16'd0;
        end else begin
            st_commit <= gs_commit && loading;
            if (gs_commit) begin
                for (l = 0; l < LAYERS; l = l + 1) begin
                    st_commit_taken[7*l+:7]  <= {{(7 - FILL_W) {1'b0}}, fill_q[l]};
                    st_commit_drop[16*l+:16] <= drop_q[l];
                end
                st_commit_unused <= unused_q;
            end
        end
    end

    assign rec_epoch    = epoch_q[rec_slot];
    assign rec_bucket   = bucket_q[rec_slot];
    assign rec_skipped  = skipped_q[rec_slot];
    assign rec_seq      = seq_q[rec_slot];
    assign rec_adjacent = adjacent_q[rec_slot];
    assign rec_lost     = lost_q[rec_slot];
    assign rec_drop     = drops_q[rec_slot];
    assign rec_unused   = unused_rec_q[rec_slot];

    generate
        for (gl = 0; gl < LAYERS; gl = gl + 1) begin : g_rec_taken
            assign rec_taken[7*gl+:7] = {
                {(7 - FILL_W) {1'b0}}, taken_q[rec_slot][FILL_W*gl+:FILL_W]
            };
        end
    endgenerate

    assign core_idle = (&slot_free) && scan_idle && enum_idle;

    // ------------------------------------------------------------------------
    // Entry pointers
    // ------------------------------------------------------------------------
    // One-hot copy of each fill count, so a window entry is written in the
    // clock of its hit through a short select path
    reg [H-1:0] next_entry_q[0:LAYERS-1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (l = 0; l < LAYERS; l = l + 1) begin
                next_entry_q[l] <= {{(H - 1) {1'b0}}, 1'b1};
            end
        end else if (gs_start) begin
            for (l = 0; l < LAYERS; l = l + 1) begin
                next_entry_q[l] <= {{(H - 1) {1'b0}}, 1'b1};
            end
        end else begin
            for (l = 0; l < LAYERS; l = l + 1) begin
                if (lane0_take[l] && lane1_take[l]) begin
                    next_entry_q[l] <= next_entry_q[l] << 2;
                end else if (lane0_take[l] || lane1_take[l]) begin
                    next_entry_q[l] <= next_entry_q[l] << 1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Write stage of the entry banks
    // ------------------------------------------------------------------------
    // Bank writes land one clock after the hit, while the fill counts and
    // window entries move in the clock of the hit. The enumerator reads a
    // slot several clocks after its end, so the late write is never seen.
    reg [ LAYERS-1:0] w_take0_q;
    reg [ LAYERS-1:0] w_take1_q;
    reg [INDEX_W-1:0] w_index0_q [0:LAYERS-1];
    reg [INDEX_W-1:0] w_index1_q [0:LAYERS-1];
    reg [        1:0] w_slot_q;
    reg [ENTRY_W-1:0] w_entry0_q;
    reg [ENTRY_W-1:0] w_entry1_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            w_take0_q <= {LAYERS{1'b0}};
            w_take1_q <= {LAYERS{1'b0}};
        end else begin
            w_take0_q <= lane0_take;
            w_take1_q <= lane1_take;
        end
    end

    always @(posedge clk) begin
        for (l = 0; l < LAYERS; l = l + 1) begin
            w_index0_q[l] <= lane0_index[l];
            w_index1_q[l] <= lane1_index[l];
        end
        w_slot_q   <= load_slot_q;
        w_entry0_q <= {gh_word[31:AHS_TF_HIT_KEEP_LSB], gh_z[15:0], gh_y[15:0], gh_x[15:0]};
        w_entry1_q <= {gh_word[63:32+AHS_TF_HIT_KEEP_LSB], gh_z[31:16], gh_y[31:16], gh_x[31:16]};
    end

    // ------------------------------------------------------------------------
    // Window fields in flops
    // ------------------------------------------------------------------------
    wire [SLOTS*H*WIN_W-1:0] win_fields[0:LAYERS-1];
    wire [      SLOTS*H-1:0] win_valid [0:LAYERS-1];

    generate
        for (gl = 0; gl < LAYERS; gl = gl + 1) begin : g_win_layer
            for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_win_slot
                for (ge = 0; ge < H; ge = ge + 1) begin : g_win_entry
                    localparam [1:0] SLOT = gs;

                    reg  [WIN_W-1:0] fields_q;
                    reg              valid_q;
                    wire             here;
                    wire             write0;
                    wire             write1;

                    assign here   = (load_slot_q == SLOT);
                    assign write0 = here && lane0_take[gl] && next_entry_q[gl][ge];
                    if (ge == 0) begin : g_first
                        assign write1 = here && lane1_take[gl] && !lane0_take[gl] && next_entry_q[gl][ge];
                    end else begin : g_next
                        assign write1 = here && lane1_take[gl]
                            && (lane0_take[gl] ? next_entry_q[gl][ge-1] : next_entry_q[gl][ge]);
                    end

                    always @(posedge clk) begin
                        if (write0) begin
                            fields_q <= {
                                gh_phi[15:0], gh_z[15:0], gh_word[AHS_TF_TICK_LSB+:AHS_TF_TICK_W]
                            };
                        end else if (write1) begin
                            fields_q <= {
                                gh_phi[31:16],
                                gh_z[31:16],
                                gh_word[32+AHS_TF_TICK_LSB+:AHS_TF_TICK_W]
                            };
                        end
                    end

                    always @(posedge clk or negedge rst_n) begin
                        if (!rst_n) begin
                            valid_q <= 1'b0;
                        end else if (gs_start && (alloc_slot == SLOT)) begin
                            valid_q <= 1'b0;
                        end else if (write0 || write1) begin
                            valid_q <= 1'b1;
                        end
                    end

                    assign win_fields[gl][(gs*H+ge)*WIN_W+:WIN_W] = fields_q;
                    assign win_valid[gl][gs*H+ge]                 = valid_q;
                end
            end
        end

        for (ge = 0; ge < SLOTS * H; ge = ge + 1) begin : g_win_out
            assign win_in_phi[16*ge+:16]  = win_fields[0][WIN_W*ge+18+:16];
            assign win_in_z[16*ge+:16]    = win_fields[0][WIN_W*ge+2+:16];
            assign win_in_tick[2*ge+:2]   = win_fields[0][WIN_W*ge+:2];
            assign win_mid_phi[16*ge+:16] = win_fields[1][WIN_W*ge+18+:16];
            assign win_mid_z[16*ge+:16]   = win_fields[1][WIN_W*ge+2+:16];
            assign win_mid_tick[2*ge+:2]  = win_fields[1][WIN_W*ge+:2];
            assign win_out_phi[16*ge+:16] = win_fields[2][WIN_W*ge+18+:16];
            assign win_out_z[16*ge+:16]   = win_fields[2][WIN_W*ge+2+:16];
            assign win_out_tick[2*ge+:2]  = win_fields[2][WIN_W*ge+:2];
        end
    endgenerate

    assign win_in_valid  = win_valid[0];
    assign win_mid_valid = win_valid[1];
    assign win_out_valid = win_valid[2];

    // ------------------------------------------------------------------------
    // Entry banks, even and odd entry index
    // ------------------------------------------------------------------------
    generate
        for (gl = 0; gl < LAYERS; gl = gl + 1) begin : g_bank_layer
            wire [        1:0] read_slot;
            wire [INDEX_W-1:0] read_index;
            wire [ENTRY_W-1:0] read_data  [0:1];
            wire [ENTRY_W-1:0] read_entry;

            assign read_slot  = rd_slot[2*gl+:2];
            assign read_index = rd_index[INDEX_W*gl+:INDEX_W];

            for (gs = 0; gs < 2; gs = gs + 1) begin : g_bank
                localparam BANK = gs;

                wire               from_lane0;
                wire               write;
                wire [  ROW_W-1:0] write_row;
                wire [ENTRY_W-1:0] write_data;
                wire [ENTRY_W-1:0] slot_data  [0:SLOTS-1];

                assign from_lane0 = w_take0_q[gl] && (w_index0_q[gl][0] == BANK[0]);
                assign write = from_lane0 || (w_take1_q[gl] && (w_index1_q[gl][0] == BANK[0]));
                assign write_row = from_lane0 ? w_index0_q[gl][INDEX_W-1:1] : w_index1_q[gl][INDEX_W-1:1];
                assign write_data = from_lane0 ? w_entry0_q : w_entry1_q;

                // One RAM per slot keeps each array within the size that
                // synthesis takes as flops
                for (ge = 0; ge < SLOTS; ge = ge + 1) begin : g_slot_ram
                    localparam [1:0] SLOT = ge;

                    ahs_dc_ram #(
                        .DEPTH(H / 2),
                        .WIDTH(ENTRY_W)
                    ) u_bank (
                        .wr_clk (clk),
                        .wr_en  (write && (w_slot_q == SLOT)),
                        .wr_addr(write_row),
                        .wr_data(write_data),
                        .rd_addr(read_index[INDEX_W-1:1]),
                        .rd_data(slot_data[ge])
                    );
                end

                assign read_data[gs] = slot_data[read_slot];
            end

            assign read_entry = read_data[read_index[0]];
            assign rd_x[16*gl+:16] = read_entry[15:0];
            assign rd_y[16*gl+:16] = read_entry[31:16];
            assign rd_z[16*gl+:16] = read_entry[47:32];
            assign rd_word[32*gl+:32] = {read_entry[ENTRY_W-1:48], {AHS_TF_HIT_KEEP_LSB{1'b0}}};
        end
    endgenerate

endmodule
