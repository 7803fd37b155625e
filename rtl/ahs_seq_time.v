// ============================================================================
// ahs_seq_time.v : reference time, close target and epoch starts
// ============================================================================
module ahs_seq_time (
    input wire clk,
    input wire rst_n,

    // time base
    input wire [31:0] tick,
    input wire        tick_valid,
    input wire        tick_jump,
    input wire        link_in_reset,
    input wire [ 9:0] cfg_lateness,

    // pointers and barrier actions from the scheduler
    input wire [29:0] close_seq,
    input wire [29:0] read_seq,
    input wire        ring_empty,
    input wire        ring_load,
    input wire        epoch_start,
    input wire        run_adopt,
    input wire [31:0] barrier_offset,
    input wire        slice_issue,

    // time and close target
    output wire [31:0] ref_time,
    output wire        time_valid,
    output wire        tick_steady,
    output wire        offset_stale,
    output wire [29:0] close_target,
    output wire [29:0] target_lead,
    output wire        target_ahead,
    output wire [29:0] ahead_target,
    output wire        epoch_young,
    output wire [29:0] target_base,

    // epochs
    output wire [29:0] seq_base,
    output wire [ 7:0] epoch,
    output wire        epoch_room,
    output wire [29:0] slice_base,
    output wire [ 7:0] slice_epoch
);

    // The shared include holds more names than this unit uses.
    /* verilator lint_off UNUSEDPARAM */
    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    localparam ENTRY_W = AHS_EPOCH_W + AHS_SEQ_W;
    localparam EPOCH_DEPTH = 4;
    localparam TICK_RUN_W = 4;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg  [ AHS_TIME_W-1:0] offset_q;
    reg                    offset_stale_q;
    reg                    jump_seen_q;
    reg  [ TICK_RUN_W-1:0] tick_run_q;
    reg  [ AHS_TIME_W-1:0] ref_q;
    reg                    time_valid_q;
    reg  [  AHS_SEQ_W-1:0] base_ref_q;
    reg  [  AHS_SEQ_W-1:0] ref_late_q;
    reg                    ref_young_q;
    reg  [  AHS_SEQ_W-1:0] base_late_q;
    reg  [  AHS_SEQ_W-1:0] target_q;
    reg                    target_young_q;
    reg  [  AHS_SEQ_W-1:0] target_base_q;
    reg                    target_ahead_q;
    reg  [  AHS_SEQ_W-1:0] ahead_target_q;

    reg  [  AHS_SEQ_W-1:0] base_q;
    reg  [AHS_EPOCH_W-1:0] epoch_q;
    reg  [  AHS_SEQ_W-1:0] current_base_q;
    reg  [AHS_EPOCH_W-1:0] current_epoch_q;
    reg                    tail_match_q;

    // ------------------------------------------------------------------------
    // Offset and time base state
    // ------------------------------------------------------------------------
    wire                   offset_load;

    assign offset_load = epoch_start || run_adopt;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            offset_q       <= {AHS_TIME_W{1'b0}};
            offset_stale_q <= 1'b0;
            jump_seen_q    <= 1'b0;
        end else begin
            if (offset_load) begin
                offset_q       <= barrier_offset;
                offset_stale_q <= 1'b0;
            end else if (link_in_reset) begin
                offset_stale_q <= 1'b1;
            end

            if (run_adopt) begin
                jump_seen_q <= tick_jump;
            end else if (tick_jump) begin
                jump_seen_q <= 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Reference time and close target
    // ------------------------------------------------------------------------
    // One subtraction or addition per stage: R, R - L, CT, then CT against C.
    // The arithmetic shift of R - L is its floor division by four. R < L is
    // taken from the borrow of the same subtraction, because a range test on
    // R - L would also match R just below 2^32. CT is kept with its compare,
    // and loads take that copy: a LATENESS raise can drop CT below C in the
    // next cycle, and loading the newer CT would move C back.
    //
    // base is sampled with the offset that forms R and travels down the
    // stages beside it, and the R < L flag moves with R - L, so every stage
    // holds the values of one R. A start load that took CT with the flag of
    // the next R could set C = base - 1 as R reaches L.
    wire [AHS_TIME_W:0] ref_late;

    assign ref_late    = {1'b0, ref_q} - {{(AHS_TIME_W + 1 - AHS_LATE_W) {1'b0}}, cfg_lateness};
    assign target_lead = target_q - close_seq;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tick_run_q     <= {TICK_RUN_W{1'b0}};
            ref_q          <= {AHS_TIME_W{1'b0}};
            time_valid_q   <= 1'b0;
            base_ref_q     <= {AHS_SEQ_W{1'b0}};
            ref_late_q     <= {AHS_SEQ_W{1'b0}};
            ref_young_q    <= 1'b0;
            base_late_q    <= {AHS_SEQ_W{1'b0}};
            target_q       <= {AHS_SEQ_W{1'b0}};
            target_young_q <= 1'b0;
            target_base_q  <= {AHS_SEQ_W{1'b0}};
            target_ahead_q <= 1'b0;
            ahead_target_q <= {AHS_SEQ_W{1'b0}};
        end else begin
            tick_run_q     <= {tick_run_q[TICK_RUN_W-2:0], tick_valid};

            // R
            ref_q          <= tick - offset_q;
            base_ref_q     <= base_q;
            time_valid_q   <= tick_valid && !jump_seen_q && !tick_jump;

            // R - L
            ref_late_q     <= ref_late[AHS_TIME_W-1:2];
            ref_young_q    <= ref_late[AHS_TIME_W];
            base_late_q    <= base_ref_q;

            // CT
            target_q       <= base_late_q + ref_late_q;
            target_young_q <= ref_young_q;
            target_base_q  <= base_late_q;

            // CT against C
            target_ahead_q <= !target_lead[AHS_SEQ_W-1] && (target_lead != {AHS_SEQ_W{1'b0}});
            ahead_target_q <= target_q;
        end
    end

    // ------------------------------------------------------------------------
    // Epoch starts
    // ------------------------------------------------------------------------
    // Each timestamp reset with closed buckets still unread queues its start
    // number and epoch, and the read side takes them over as P reaches the
    // start. An epoch that closed no bucket is overwritten in place. With
    // EPOCH_DEPTH starts pending, a further timestamp reset waits for room.
    wire [    ENTRY_W-1:0] fifo_head;
    // Only the start number of the tail is compared
    /* verilator lint_off UNUSEDSIGNAL */
    wire [    ENTRY_W-1:0] fifo_tail;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                   fifo_empty;
    wire                   fifo_full;
    wire [    ENTRY_W-1:0] epoch_entry;
    wire                   epoch_direct;
    wire                   epoch_replace;
    wire                   epoch_push;
    wire                   head_match;
    wire                   fifo_pop;
    wire [AHS_EPOCH_W-1:0] epoch_next;

    assign epoch_next    = epoch_q + 1'b1;
    assign epoch_entry   = {epoch_next, close_seq};
    assign epoch_direct  = fifo_empty && ring_empty;
    assign epoch_replace = !fifo_empty && tail_match_q;
    assign epoch_room    = epoch_direct || epoch_replace || !fifo_full;
    assign epoch_push    = epoch_start && !epoch_direct && !epoch_replace;
    assign head_match    = !fifo_empty && (fifo_head[AHS_SEQ_W-1:0] == read_seq);
    assign fifo_pop      = (slice_issue && head_match) || (ring_load && !fifo_empty);

    ahs_epoch_fifo #(
        .DEPTH(EPOCH_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_epoch_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .push   (epoch_push),
        .replace(epoch_start && epoch_replace),
        .data_in(epoch_entry),
        .pop    (fifo_pop),
        .head   (fifo_head),
        .tail   (fifo_tail),
        .empty  (fifo_empty),
        .full   (fifo_full)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            base_q          <= {AHS_SEQ_W{1'b0}};
            epoch_q         <= {AHS_EPOCH_W{1'b0}};
            current_base_q  <= {AHS_SEQ_W{1'b0}};
            current_epoch_q <= {AHS_EPOCH_W{1'b0}};
            tail_match_q    <= 1'b0;
        end else begin
            // The compare is a cycle old when an epoch starts. The epoch step
            // waits while C moves, so C has not changed since.
            tail_match_q <= (fifo_tail[AHS_SEQ_W-1:0] == close_seq);

            if (epoch_start) begin
                base_q  <= close_seq;
                epoch_q <= epoch_next;
            end

            if (epoch_start && epoch_direct) begin
                current_base_q  <= close_seq;
                current_epoch_q <= epoch_next;
            end else if (fifo_pop) begin
                current_base_q  <= fifo_head[AHS_SEQ_W-1:0];
                current_epoch_q <= fifo_head[ENTRY_W-1:AHS_SEQ_W];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign ref_time     = ref_q;
    assign time_valid   = time_valid_q;
    assign tick_steady  = &tick_run_q;
    assign offset_stale = offset_stale_q;
    assign close_target = target_q;
    assign target_ahead = target_ahead_q;
    assign ahead_target = ahead_target_q;
    assign epoch_young  = target_young_q;
    assign target_base  = target_base_q;
    // The extenders add base one stage after they unwrap against R, so base
    // leaves one stage behind R.
    assign seq_base     = base_late_q;
    assign epoch        = epoch_q;
    assign slice_base   = head_match ? fifo_head[AHS_SEQ_W-1:0] : current_base_q;
    assign slice_epoch  = head_match ? fifo_head[ENTRY_W-1:AHS_SEQ_W] : current_epoch_q;

endmodule
