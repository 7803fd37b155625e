// ============================================================================
// ahs_tf_pairs_fv.sv : exactly-once pair proof through the pair cut
// ============================================================================
// The pair enumerator with the narrowing lane replaced by a stand-in of
// equal latency whose cut vector is free for every inner hit. One record,
// chosen freely as it loads, and one pair of inner and outer numbers, a
// free constant, are followed from the record stage through the lane, the
// cap stage and the group FIFO to the issue stage.
module ahs_tf_pairs_fv #(
    parameter H         = 8,
    parameter OUT_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,

    input wire                 sr_valid,
    input wire [          1:0] sr_kind,
    input wire [          1:0] sr_cur_slot,
    input wire [          1:0] sr_prev_slot,
    input wire                 sr_seed_prev,
    input wire [$clog2(H)-1:0] sr_seed_index,
    input wire [      2*H-1:0] sr_inner,
    input wire [      2*H-1:0] sr_outer,
    input wire [      2*H-1:0] sr_first_outer,
    input wire [          3:0] sr_count,
    input wire [$clog2(H):0]   sr_inner_prev_count,
    input wire [$clog2(H):0]   sr_inner_cur_count,
    input wire [$clog2(H):0]   sr_outer_prev_count,
    input wire [$clog2(H):0]   sr_outer_cur_count,
    input wire [         15:0] sr_seeds,

    input wire fit_credit,
    input wire out_credit,

    input wire [       1:0] cfg_charge,
    input wire [      31:0] cfg_kappa_max,
    input wire [      31:0] cfg_dz_max,
    input wire [      15:0] cfg_ratio_phi,
    input wire [      15:0] cfg_ratio_z,
    input wire [4*H*16-1:0] win_in_phi,
    input wire [4*H*16-1:0] win_in_z,
    input wire [4*H*16-1:0] win_mid_phi,
    input wire [4*H*16-1:0] win_mid_z,
    input wire [4*H*16-1:0] win_out_phi,
    input wire [4*H*16-1:0] win_out_z,
    input wire [  3*16-1:0] rd_x,
    input wire [  3*16-1:0] rd_y,
    input wire [  3*16-1:0] rd_z,
    input wire [  3*32-1:0] rd_word,
    input wire [       7:0] rec_epoch,
    input wire [      29:0] rec_bucket,
    input wire [      31:0] rec_skipped,
    input wire [      29:0] rec_seq,
    input wire              rec_adjacent,
    input wire              rec_lost,
    input wire [   3*7-1:0] rec_taken,
    input wire [  3*16-1:0] rec_drop,
    input wire [    16-1:0] rec_unused,

    input wire                track_start,
    input wire [$clog2(H):0]  track_inner,
    input wire [$clog2(H):0]  track_outer
);

    `include "ahs_tf_defs.vh"

    localparam INDEX_W = $clog2(H);
    localparam NUMBER_W = INDEX_W + 1;
    localparam COUNT_W = NUMBER_W + 1;
    localparam GROUP_DEPTH = AHS_TF_GROUP_DEPTH;
    localparam SLOT_W = $clog2(GROUP_DEPTH);
    localparam LANE = AHS_TF_NARROW_DEPTH - 2;
    localparam [2*H-1:0] CUR_HALF = {{H{1'b1}}, {H{1'b0}}};

    integer i;
    integer k;

    // ------------------------------------------------------------------------
    // Pairs of a record
    // ------------------------------------------------------------------------
    // A seed of B - 1 pairs an inner hit of B - 1 only with outer hits of B.
    function [2*H-1:0] outer_of;
        input [2*H-1:0] outer;
        input seed_prev;
        input [NUMBER_W-1:0] inner;
        begin
            outer_of = (seed_prev && !inner[NUMBER_W-1]) ? (outer & CUR_HALF) : outer;
        end
    endfunction

    function [9:0] ones;
        input [2*H-1:0] bits;
        integer position;
        begin
            ones = 10'd0;
            for (position = 0; position < 2 * H; position = position + 1) begin
                ones = ones + {9'd0, bits[position]};
            end
        end
    endfunction

    // Pairs of a set of inner hits: those of B - 1 of a seed in B - 1 take
    // only the outer hits of B
    function [9:0] pairs_of;
        input [2*H-1:0] inner;
        input [2*H-1:0] outer;
        input seed_prev;
        reg [9:0] inner_prev;
        reg [9:0] inner_cur;
        begin
            inner_prev = ones(inner & ~CUR_HALF);
            inner_cur  = ones(inner & CUR_HALF);
            pairs_of   = inner_cur * ones(outer) + inner_prev * ones(seed_prev ? (outer & CUR_HALF) : outer);
        end
    endfunction

    // Bits from the lowest set bit up
    function [2*H-1:0] from_lowest;
        input [2*H-1:0] bits;
        reg seen;
        integer position;
        begin
            seen = 1'b0;
            for (position = 0; position < 2 * H; position = position + 1) begin
                seen                  = seen || bits[position];
                from_lowest[position] = seen;
            end
        end
    endfunction

    // Set bits below a number
    function [9:0] rank;
        input [2*H-1:0] bits;
        input [NUMBER_W-1:0] number;
        integer position;
        begin
            rank = 10'd0;
            for (position = 0; position < 2 * H; position = position + 1) begin
                if (position < number) begin
                    rank = rank + {9'd0, bits[position]};
                end
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Enumerator, with the lane stand-in of ahs_tf_pair_lane_free.sv
    // ------------------------------------------------------------------------
    wire                   sr_pop;
    wire [        3*2-1:0] rd_slot;
    wire [3*$clog2(H)-1:0] rd_index;
    wire [            1:0] rec_slot;
    wire                   sd_valid;
    wire [            1:0] sd_slot;
    wire                   fi_valid;
    wire [            1:0] fi_kind;
    wire [           95:0] fi_word;
    wire [            2:0] fi_prev;
    wire [           47:0] fi_x;
    wire [           47:0] fi_y;
    wire [           47:0] fi_z;
    wire [          181:0] fi_step;
    wire                   ev_cand;
    wire [           15:0] ev_cap_drops;
    wire [           15:0] ev_cut_pairs;
    wire                   enum_idle;

    ahs_tf_pair_enum #(
        .H        (H),
        .OUT_DEPTH(OUT_DEPTH)
    ) u_enum (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg_charge         (cfg_charge),
        .cfg_kappa_max      (cfg_kappa_max),
        .cfg_dz_max         (cfg_dz_max),
        .cfg_ratio_phi      (cfg_ratio_phi),
        .cfg_ratio_z        (cfg_ratio_z),
        .win_in_phi         (win_in_phi),
        .win_in_z           (win_in_z),
        .win_mid_phi        (win_mid_phi),
        .win_mid_z          (win_mid_z),
        .win_out_phi        (win_out_phi),
        .win_out_z          (win_out_z),
        .sr_valid           (sr_valid),
        .sr_kind            (sr_kind),
        .sr_cur_slot        (sr_cur_slot),
        .sr_prev_slot       (sr_prev_slot),
        .sr_seed_prev       (sr_seed_prev),
        .sr_seed_index      (sr_seed_index),
        .sr_inner           (sr_inner),
        .sr_outer           (sr_outer),
        .sr_first_outer     (sr_first_outer),
        .sr_count           (sr_count),
        .sr_inner_prev_count(sr_inner_prev_count),
        .sr_inner_cur_count (sr_inner_cur_count),
        .sr_outer_prev_count(sr_outer_prev_count),
        .sr_outer_cur_count (sr_outer_cur_count),
        .sr_seeds           (sr_seeds),
        .sr_pop             (sr_pop),
        .fit_credit         (fit_credit),
        .out_credit         (out_credit),
        .rd_slot            (rd_slot),
        .rd_index           (rd_index),
        .rd_x               (rd_x),
        .rd_y               (rd_y),
        .rd_z               (rd_z),
        .rd_word            (rd_word),
        .rec_slot           (rec_slot),
        .rec_epoch          (rec_epoch),
        .rec_bucket         (rec_bucket),
        .rec_skipped        (rec_skipped),
        .rec_seq            (rec_seq),
        .rec_adjacent       (rec_adjacent),
        .rec_lost           (rec_lost),
        .rec_taken          (rec_taken),
        .rec_drop           (rec_drop),
        .rec_unused         (rec_unused),
        .sd_valid           (sd_valid),
        .sd_slot            (sd_slot),
        .fi_valid           (fi_valid),
        .fi_kind            (fi_kind),
        .fi_word            (fi_word),
        .fi_prev            (fi_prev),
        .fi_x               (fi_x),
        .fi_y               (fi_y),
        .fi_z               (fi_z),
        .fi_step            (fi_step),
        .ev_cand            (ev_cand),
        .ev_cap_drops       (ev_cap_drops),
        .ev_cut_pairs       (ev_cut_pairs),
        .enum_idle          (enum_idle)
    );

    // ------------------------------------------------------------------------
    // Reset in the first cycle only, tracked pair constant
    // ------------------------------------------------------------------------
    reg                started_q = 1'b0;
    reg [NUMBER_W-1:0] track_inner_q;
    reg [NUMBER_W-1:0] track_outer_q;

    always @(posedge clk) begin
        started_q     <= 1'b1;
        track_inner_q <= track_inner;
        track_outer_q <= track_outer;
    end

    // ------------------------------------------------------------------------
    // Seed records as the scan leaves them
    // ------------------------------------------------------------------------
    // A record waits unchanged until it is taken, a seed record has an inner
    // hit, and a header carries a CAND_MAX of 1 to 15. Credits come back as
    // fast as items issue, because a clock without a credit only repeats the
    // state of the issue stage.
    reg         wait_q;
    reg  [38:0] wait_record_q;
    wire [38:0] record = {sr_kind, sr_seed_prev, sr_inner, sr_outer, sr_count};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wait_q <= 1'b0;
        end else begin
            wait_q        <= sr_valid && !sr_pop;
            wait_record_q <= record;
        end
    end

    always @(*) begin
        assume (rst_n == started_q);
        if (started_q) begin
            assume (track_inner == track_inner_q && track_outer == track_outer_q);
        end
        assume (u_enum.credit_q != 0);
        if (wait_q) begin
            assume (sr_valid && record == wait_record_q);
        end
        if (sr_valid) begin
            assume (sr_kind != 2'd3);
            if (sr_kind == AHS_TF_KIND_TRACK) begin
                assume (sr_inner != {2 * H{1'b0}});
            end
            if (sr_kind == AHS_TF_KIND_HEADER) begin
                assume (sr_count != 4'd0);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Tracking state
    // ------------------------------------------------------------------------
    localparam VECTOR_W = (2 * H > 32) ? 2 * H : 32;
    localparam ENTRY_W = 2 + 2 + 2 + 1 + INDEX_W + NUMBER_W + VECTOR_W + AHS_TF_CAND_W;
    localparam [1:0] GROUP_NONE = 2'd0;
    localparam [1:0] GROUP_FIFO = 2'd1;
    localparam [1:0] GROUP_ISSUE = 2'd2;

    wire                 fifo_empty = u_enum.u_narrow.fifo_empty;
    wire [   SLOT_W-1:0] fifo_rd = u_enum.u_narrow.fifo_rd_q;
    wire [   SLOT_W-1:0] fifo_wr = u_enum.u_narrow.fifo_wr_q;
    wire [     SLOT_W:0] fifo_used = u_enum.u_narrow.fifo_used_q;
    wire                 push = u_enum.u_narrow.push;
    wire                 issue_load = u_enum.issue_load;
    wire [  ENTRY_W-1:0] push_entry = u_enum.u_narrow.push_entry;

    reg  [          1:0] group_q;
    reg  [   SLOT_W-1:0] group_slot_q;
    reg  [  ENTRY_W-1:0] group_entry_q;
    reg  [      2*H-1:0] group_vector_q;
    reg  [          3:0] group_left_q;
    reg                  expect_q;
    reg  [          1:0] issued_q;
    wire [   SLOT_W-1:0] group_ahead = group_slot_q - fifo_rd;

    reg           in_record_q;
    reg           held_prev_q;
    reg [2*H-1:0] held_inner_q;
    reg [2*H-1:0] held_outer_q;
    reg           picked_q;
    reg [LANE:1]  record_lane_q;
    reg [LANE:1]  item_lane_q;
    reg           counts_due_q;
    reg [NUMBER_W-1:0] lane_number_q[1:LANE];
    reg [2*H-1:0] lane_outer_q[1:LANE];
    reg [LANE:1]  lane_first_q;
    reg [LANE:1]  lane_last_q;
    reg [2*H-1:0] picked_set_q;
    reg [2*H-1:0] in_lane_set;
    reg [2*H-1:0] passed_set;

    wire tracking = in_record_q || (record_lane_q != {LANE{1'b0}}) || counts_due_q || (group_q != GROUP_NONE);

    // ------------------------------------------------------------------------
    // Tracked record in the record stage
    // ------------------------------------------------------------------------
    wire narrow_load = u_enum.u_narrow.load;
    wire pick = u_enum.u_narrow.pick;
    wire pick_track = u_enum.u_narrow.pick_track;
    wire rec_last = u_enum.u_narrow.rec_last;
    wire [NUMBER_W-1:0] pick_inner = u_enum.u_narrow.inner_number;

    wire          start_now = narrow_load && (sr_kind == AHS_TF_KIND_TRACK) && track_start && !tracking;
    wire          tracked_pick = in_record_q && pick_track && (pick_inner == track_inner_q);
    wire          pair_in_record = held_inner_q[track_inner_q]
        && outer_of(held_outer_q, held_prev_q, track_inner_q)[track_outer_q];

    // ------------------------------------------------------------------------
    // Tracked record at the cap stage
    // ------------------------------------------------------------------------
    wire                out_valid = u_enum.u_narrow.out_valid;
    wire                out_last = u_enum.u_narrow.out_last;
    wire                out_first = u_enum.u_narrow.out_first;
    wire [         1:0] out_kind = u_enum.u_narrow.out_kind;
    wire [NUMBER_W-1:0] out_inner = u_enum.u_narrow.out_inner_number;
    wire [     2*H-1:0] narrow_outer = u_enum.u_narrow.narrow_outer;
    wire [ COUNT_W-1:0] narrow_count = u_enum.u_narrow.narrow_count;
    wire [ COUNT_W-1:0] match_count = u_enum.u_narrow.match_count;
    wire [         3:0] left = u_enum.u_narrow.left;
    wire [         3:0] cand_max = u_enum.u_narrow.cand_max_q;
    wire                record_out = record_lane_q[LANE];
    wire                item_out = item_lane_q[LANE];

    reg  [         9:0] sum_pairs_q;
    reg  [         9:0] sum_kept_q;
    reg  [         9:0] sum_left_q;
    reg                 item_seen_q;
    reg                 out_started_q;
    reg  [         9:0] sum_counts_q;
    reg  [         9:0] record_pairs_q;
    reg  [         9:0] item_counts_q;
    wire [         9:0] sum_pairs_now = sum_pairs_q + {{(10 - COUNT_W) {1'b0}}, match_count};
    wire [         9:0] sum_kept_now = sum_kept_q + {{(10 - COUNT_W) {1'b0}}, narrow_count};
    wire [         9:0] sum_left_now = sum_left_q + {6'd0, left};
    wire [         9:0] capped_now = (sum_kept_now > {6'd0, cand_max}) ? {6'd0, cand_max} : sum_kept_now;
    wire [         9:0] sum_counts_now = sum_counts_q + ev_cap_drops[9:0] + ev_cut_pairs[9:0];

    // ------------------------------------------------------------------------
    // Tracked inner hit's group from the cap stage to the issue stage
    // ------------------------------------------------------------------------
    wire                 expect_now = pair_in_record && narrow_outer[track_outer_q]
        && (rank(narrow_outer, track_outer_q) < {6'd0, left});
    wire                 tracked_fire = (group_q == GROUP_ISSUE) && u_enum.fire_pair
        && (u_enum.outer_number == track_outer_q);
    wire [          1:0] issued_now = issued_q + {1'b0, tracked_fire};
    wire                 group_end = (group_q == GROUP_ISSUE) && u_enum.fire && u_enum.last_item;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_record_q   <= 1'b0;
            picked_q      <= 1'b0;
            record_lane_q <= {LANE{1'b0}};
            item_lane_q   <= {LANE{1'b0}};
            sum_pairs_q   <= 10'd0;
            sum_kept_q    <= 10'd0;
            sum_left_q    <= 10'd0;
            item_seen_q   <= 1'b0;
            out_started_q <= 1'b0;
            counts_due_q  <= 1'b0;
            sum_counts_q  <= 10'd0;
            group_q       <= GROUP_NONE;
            issued_q      <= 2'd0;
        end else begin
            // record stage
            if (start_now) begin
                in_record_q    <= 1'b1;
                held_prev_q    <= sr_seed_prev;
                held_inner_q   <= sr_inner;
                held_outer_q   <= sr_outer;
                record_pairs_q <= pairs_of(sr_inner, sr_outer, sr_seed_prev);
                picked_q       <= 1'b0;
                sum_pairs_q    <= 10'd0;
                sum_kept_q     <= 10'd0;
                sum_left_q     <= 10'd0;
                sum_counts_q   <= 10'd0;
                item_seen_q    <= 1'b0;
                out_started_q  <= 1'b0;
            end else if (in_record_q && pick && rec_last) begin
                in_record_q <= 1'b0;
            end
            if (tracked_pick) begin
                picked_q <= 1'b1;
            end
            if (start_now) begin
                picked_set_q <= {2 * H{1'b0}};
            end else if (in_record_q && pick_track) begin
                picked_set_q[pick_inner] <= 1'b1;
            end
            lane_number_q[1] <= pick_inner;
            lane_outer_q[1]  <= u_enum.u_narrow.pick_outer;
            lane_first_q     <= {lane_first_q[LANE-1:1], u_enum.u_narrow.rec_first_q};
            lane_last_q      <= {lane_last_q[LANE-1:1], rec_last};
            for (k = 2; k <= LANE; k = k + 1) begin
                lane_number_q[k] <= lane_number_q[k-1];
                lane_outer_q[k]  <= lane_outer_q[k-1];
            end
            record_lane_q <= {record_lane_q[LANE-1:1], in_record_q && pick_track};
            item_lane_q   <= {item_lane_q[LANE-1:1], tracked_pick};

            // cap stage, and the counts one clock later
            if (record_out) begin
                sum_pairs_q <= sum_pairs_now;
                sum_kept_q  <= sum_kept_now;
                sum_left_q  <= sum_left_now;
                out_started_q <= 1'b1;
                if (item_out) begin
                    item_seen_q <= 1'b1;
                end
            end
            counts_due_q  <= record_out;
            item_counts_q <= {{(10 - COUNT_W) {1'b0}}, match_count} - {6'd0, left};
            if (counts_due_q) begin
                sum_counts_q <= sum_counts_now;
            end

            // tracked group
            if (item_out) begin
                expect_q       <= expect_now;
                group_entry_q  <= push_entry;
                group_vector_q <= narrow_outer;
                group_left_q   <= left;
                issued_q       <= 2'd0;
                if (push && issue_load && fifo_empty) begin
                    group_q <= GROUP_ISSUE;
                end else if (push) begin
                    group_q      <= GROUP_FIFO;
                    group_slot_q <= fifo_wr;
                end
            end else if ((group_q == GROUP_FIFO) && issue_load && !fifo_empty && (fifo_rd == group_slot_q)) begin
                group_q <= GROUP_ISSUE;
            end else if (group_end) begin
                group_q  <= GROUP_NONE;
                issued_q <= 2'd0;
            end else if (tracked_fire && issued_q != 2'd3) begin
                issued_q <= issued_now;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Record stage and lane
    // ------------------------------------------------------------------------
    // Fields of lane stage 1 to LANE, as the record stage packs them
    localparam PAYLOAD_W = AHS_TF_CAND_W + 2 * AHS_TF_WIN_W;
    localparam LAST_AT = PAYLOAD_W;
    localparam FIRST_AT = LAST_AT + 1;
    localparam NUMBER_AT = FIRST_AT + 1;
    localparam KIND_AT = NUMBER_AT + NUMBER_W + INDEX_W + 1 + 2 + 2;
    localparam CAND_AT = 2 * AHS_TF_WIN_W;
    localparam HEAD_STAGES = 4;

    function [7:0] lane_field;
        input integer stage;
        input integer at;
        input integer width;
        reg [KIND_AT+1:0] line;
        begin
            line = (stage <= HEAD_STAGES) ? u_enum.u_narrow.u_lane_head.g_flops.line_q[stage-1]
                                          : u_enum.u_narrow.u_lane_tail.g_flops.line_q[stage-HEAD_STAGES-1];
            lane_field = (line >> at) & ((8'd1 << width) - 8'd1);
        end
    endfunction

    // Inner hits of the tracked record in the lane, and those past it
    always @(*) begin
        in_lane_set = {2 * H{1'b0}};
        for (k = 1; k <= LANE; k = k + 1) begin
            if (record_lane_q[k]) begin
                in_lane_set[lane_number_q[k]] = 1'b1;
            end
        end
        passed_set = picked_set_q & ~in_lane_set;
    end

    always @(*) begin
        if (rst_n && started_q) begin
            if (tracking) begin
                assert (record_pairs_q == pairs_of(held_inner_q, held_outer_q, held_prev_q));
                assert (held_inner_q != {2 * H{1'b0}});
                assert (picked_set_q == (picked_set_q & held_inner_q));
                if (!in_record_q) begin
                    assert (picked_set_q == held_inner_q);
                end
                assert (in_lane_set == (in_lane_set & picked_set_q));
                assert (sum_pairs_q == pairs_of(passed_set, held_outer_q, held_prev_q));
                assert (sum_kept_q <= sum_pairs_q);
                assert (out_started_q == (passed_set != {2 * H{1'b0}}));
                assert (item_seen_q == passed_set[track_inner_q]);
            end
            if (in_record_q) begin
                assert (u_enum.u_narrow.rec_valid_q && u_enum.u_narrow.rec_kind_q == AHS_TF_KIND_TRACK);
                assert (u_enum.u_narrow.rec_inner_q != {2 * H{1'b0}});
                assert (u_enum.u_narrow.rec_inner_q == (held_inner_q & from_lowest(u_enum.u_narrow.rec_inner_q)));
                assert (u_enum.u_narrow.rec_inner_groups_q == u_enum.u_narrow.group_flags(u_enum.u_narrow.rec_inner_q));
                assert (u_enum.u_narrow.rec_outer_q == held_outer_q);
                assert (u_enum.u_narrow.rec_seed_prev_q == held_prev_q);
                assert (picked_q == (held_inner_q[track_inner_q] && !u_enum.u_narrow.rec_inner_q[track_inner_q]));
                assert (picked_set_q == (held_inner_q & ~u_enum.u_narrow.rec_inner_q));
                assert (u_enum.u_narrow.rec_first_q == (picked_set_q == {2 * H{1'b0}}));
                if (picked_set_q == {2 * H{1'b0}}) begin
                    assert (!out_started_q && record_lane_q == {LANE{1'b0}});
                end
                if (pick_track) begin
                    assert (held_inner_q[pick_inner]);
                    assert (u_enum.u_narrow.pick_outer == outer_of(held_outer_q, held_prev_q, pick_inner));
                end
            end
            for (k = 1; k <= LANE; k = k + 1) begin
                if (u_enum.u_narrow.lane_valid_q[k-1]) begin
                    assert (lane_field(k, NUMBER_AT, NUMBER_W) == {{(8 - NUMBER_W) {1'b0}}, lane_number_q[k]});
                    assert (lane_field(k, FIRST_AT, 1) == {7'd0, lane_first_q[k]});
                    assert (lane_field(k, LAST_AT, 1) == {7'd0, lane_last_q[k]});
                    if (k < LANE) begin
                        assert (u_enum.u_narrow.u_lane.outer_q[k] == lane_outer_q[k]);
                    end
                    if (lane_field(k, KIND_AT, 2) == AHS_TF_KIND_HEADER) begin
                        assert (lane_field(k, CAND_AT, AHS_TF_CAND_W) != 8'd0);
                    end
                end
                // the tracked record's items are picked without another
                // item between them
                if (u_enum.u_narrow.lane_valid_q[k-1] && !record_lane_q[k]) begin
                    if ((record_lane_q >> k) != 7'd0) begin
                        assert (!in_record_q && ((record_lane_q & ((8'd1 << (k - 1)) - 8'd1)) == 7'd0));
                    end
                    if ((record_lane_q & ((8'd1 << (k - 1)) - 8'd1)) != 7'd0) begin
                        assert (!out_started_q);
                    end
                    if (in_record_q) begin
                        assert (!out_started_q);
                    end
                end
                if (record_lane_q[k]) begin
                    assert (lane_last_q[k] == (!in_record_q && ((record_lane_q & ((8'd1 << (k - 1)) - 8'd1)) == 7'd0)));
                    assert (lane_first_q[k] == (!out_started_q && ((record_lane_q >> k) == 7'd0)));
                    assert (u_enum.u_narrow.lane_valid_q[k-1]);
                    assert (lane_field(k, KIND_AT, 2) == AHS_TF_KIND_TRACK);
                    assert (lane_outer_q[k] == outer_of(held_outer_q, held_prev_q, lane_number_q[k]));
                    assert (held_inner_q[lane_number_q[k]]);
                end
                if (item_lane_q[k]) begin
                    assert (record_lane_q[k] && lane_number_q[k] == track_inner_q);
                end
                if (record_lane_q[k] && lane_number_q[k] == track_inner_q) begin
                    assert (item_lane_q[k]);
                end
                for (i = 1; i < k; i = i + 1) begin
                    if (record_lane_q[k] && record_lane_q[i]) begin
                        assert (lane_number_q[i] > lane_number_q[k]);
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Cap stage: pairs, candidates, cap drops and cut pairs of the record
    // ------------------------------------------------------------------------
    always @(*) begin
        if (rst_n && started_q) begin
            if (record_out) begin
                assert (out_valid && out_kind == AHS_TF_KIND_TRACK);
                assert (out_first == !out_started_q);
                assert (held_inner_q[out_inner]);
                assert (out_inner == lane_number_q[LANE]);
                assert (narrow_outer == (narrow_outer & outer_of(held_outer_q, held_prev_q, out_inner)));
                assert ({{(10 - COUNT_W) {1'b0}}, match_count} == ones(outer_of(held_outer_q, held_prev_q, out_inner)));
                assert ({{(10 - COUNT_W) {1'b0}}, narrow_count} == ones(narrow_outer));
                assert (u_enum.u_narrow.taken_base == sum_left_q[3:0]);
                assert (sum_left_now == capped_now);
                if (item_out) begin
                    assert (out_inner == track_inner_q);
                end
                if (out_last) begin
                    assert (sum_pairs_now == record_pairs_q);
                    assert ((item_seen_q || item_out) == held_inner_q[track_inner_q]);
                end
            end
            // running sums of the record's items that have left the lane
            if (!out_started_q) begin
                assert (sum_pairs_q == 10'd0 && sum_kept_q == 10'd0 && sum_left_q == 10'd0 && !item_seen_q);
                assert (sum_counts_q == 10'd0 && !counts_due_q);
            end else if (in_record_q || (record_lane_q != {LANE{1'b0}})) begin
                assert (sum_left_q == ((sum_kept_q > {6'd0, cand_max}) ? {6'd0, cand_max} : sum_kept_q));
                assert (u_enum.u_narrow.taken_q == sum_left_q[3:0]);
            end
            assert (cand_max != 4'd0);
            if (u_enum.u_narrow.rec_valid_q && u_enum.u_narrow.rec_kind_q == AHS_TF_KIND_HEADER) begin
                assert (u_enum.u_narrow.rec_payload_q[2*AHS_TF_WIN_W+:AHS_TF_CAND_W] != 4'd0);
            end

            // the counts of each item follow one clock later, and close the
            // sum one clock after the last item
            if (counts_due_q) begin
                    assert (ev_cap_drops[9:0] + ev_cut_pairs[9:0] == item_counts_q);
                assert (ev_cap_drops[15:10] == 6'd0 && ev_cut_pairs[15:10] == 6'd0);
                assert (sum_counts_q + item_counts_q + sum_left_q == sum_pairs_q);
            end else if (out_started_q) begin
                assert (sum_counts_q + sum_left_q == sum_pairs_q);
            end
            if (counts_due_q && !in_record_q && (record_lane_q == {LANE{1'b0}})) begin
                assert (sum_left_q + sum_counts_now == record_pairs_q);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Group FIFO and issue stage
    // ------------------------------------------------------------------------
    reg [SLOT_W+1:0] lane_items;

    always @(*) begin
        lane_items = {(SLOT_W + 2) {1'b0}};
        for (k = 0; k < LANE; k = k + 1) begin
            lane_items = lane_items + {{(SLOT_W + 1) {1'b0}}, u_enum.u_narrow.lane_valid_q[k]};
        end
        if (rst_n && started_q) begin
            // every item in the lane or the FIFO holds one reserved entry
            assert (fifo_wr == fifo_rd + fifo_used[SLOT_W-1:0]);
            assert ({1'b0, u_enum.u_narrow.reserved_q} == lane_items + {1'b0, fifo_used});
            assert ({1'b0, u_enum.u_narrow.reserved_q} <= GROUP_DEPTH);
            assert (u_enum.u_narrow.room_q == (u_enum.u_narrow.reserved_q != GROUP_DEPTH));
            assert (issued_now <= 2'd1);
            if (group_q != GROUP_ISSUE) begin
                assert (issued_q == 2'd0);
            end
            if (group_q != GROUP_NONE) begin
                assert (item_seen_q && passed_set[track_inner_q]);
            end
            if (group_q == GROUP_FIFO) begin
                assert (u_enum.u_narrow.u_groups.mem[group_slot_q] == group_entry_q);
                assert ({1'b0, group_ahead} < fifo_used);
            end
            if (group_q != GROUP_NONE) begin
                assert (group_entry_q[AHS_TF_CAND_W+:2*H] == group_vector_q);
                assert (group_entry_q[AHS_TF_CAND_W-1:0] == group_left_q);
                assert (group_entry_q[ENTRY_W-1-:2] == AHS_TF_KIND_TRACK);
                assert (group_entry_q[AHS_TF_CAND_W+VECTOR_W+:NUMBER_W] == track_inner_q);
                assert (group_left_q != 4'd0);
                assert ({6'd0, group_left_q} <= ones(group_vector_q));
                assert (held_inner_q[track_inner_q]);
                assert (group_vector_q == (group_vector_q & outer_of(held_outer_q, held_prev_q, track_inner_q)));
                assert (expect_q == (pair_in_record && group_vector_q[track_outer_q]
                                     && (rank(group_vector_q, track_outer_q) < {6'd0, group_left_q})));
            end
            if (group_q == GROUP_ISSUE) begin
                assert (u_enum.cur_valid_q && u_enum.cur_kind_q == AHS_TF_KIND_TRACK);
                assert (u_enum.inner_number_q == track_inner_q);
                assert (u_enum.outer_q != {2 * H{1'b0}});
                assert (u_enum.outer_q == (group_vector_q & from_lowest(u_enum.outer_q)));
                assert (u_enum.outer_groups_q == u_enum.group_flags(u_enum.outer_q));
                assert (u_enum.left_q != 4'd0);
                assert ({6'd0, u_enum.left_q} + ones(group_vector_q) - ones(u_enum.outer_q) == {6'd0, group_left_q});
                assert (issued_q == {1'b0, group_vector_q[track_outer_q] && !u_enum.outer_q[track_outer_q]});
                if (group_end) begin
                    assert (issued_now == {1'b0, expect_q});
                end
            end
            if (item_out && !push) begin
                assert (!expect_now);
            end
        end
    end

`ifdef TF_REACH
    // The tracked pair issued from a group of two or more candidates of a
    // seed in B - 1, a capped seed, a seed whose every pair is cut, and the
    // tracked pair removed by the cut
    always @(*) begin
        if (rst_n && started_q) begin
            cover (group_end && issued_now == 2'd1 && held_prev_q && group_left_q >= 4'd2);
            cover (record_out && out_last && sum_kept_now > {6'd0, cand_max});
            cover (record_out && out_last && sum_kept_now == 10'd0 && sum_pairs_now >= 10'd2);
            cover (item_out && pair_in_record && !narrow_outer[track_outer_q]);
        end
    end
`endif

endmodule
