// ============================================================================
// ahs_tf_pairs_fv.sv : exactly-once pair walk proof
// ============================================================================
// The pair enumerator alone. A seed record carries the match vectors that
// the scan leaves after its exactly-once mask, and one tracked pair of inner
// and outer numbers, a free constant, is counted as it issues.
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
    input wire [          3:0] sr_count,
    input wire [         15:0] sr_seeds,

    input wire fit_credit,
    input wire out_credit,

    input wire [     1:0] cfg_charge,
    input wire [    31:0] cfg_kappa_max,
    input wire [    31:0] cfg_dz_max,
    input wire [3*16-1:0] rd_x,
    input wire [3*16-1:0] rd_y,
    input wire [3*16-1:0] rd_z,
    input wire [3*32-1:0] rd_word,
    input wire [     7:0] rec_epoch,
    input wire [    29:0] rec_bucket,
    input wire [    31:0] rec_skipped,
    input wire [    29:0] rec_seq,
    input wire            rec_adjacent,
    input wire            rec_lost,
    input wire [ 3*7-1:0] rec_taken,
    input wire [3*16-1:0] rec_drop,
    input wire [  16-1:0] rec_unused,

    input wire [$clog2(H):0] track_inner,
    input wire [$clog2(H):0] track_outer
);

    `include "ahs_tf_defs.vh"

    localparam NUMBER_W = $clog2(H) + 1;
    localparam [2*H-1:0] CUR_HALF = {{H{1'b1}}, {H{1'b0}}};

    integer i;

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

    reg  [2*H-1:0] first_outer;
    reg  [    9:0] record_pairs;
    reg            lowest_found;

    always @(*) begin
        first_outer  = sr_outer;
        record_pairs = 10'd0;
        lowest_found = 1'b0;
        for (i = 0; i < 2 * H; i = i + 1) begin
            if (sr_inner[i]) begin
                record_pairs = record_pairs + ones(outer_of(sr_outer, sr_seed_prev, i[NUMBER_W-1:0]));
                if (!lowest_found) begin
                    first_outer = outer_of(sr_outer, sr_seed_prev, i[NUMBER_W-1:0]);
                end
                lowest_found = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Enumerator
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
    wire                   enum_idle;
    wire [   NUMBER_W-1:0] inner_prev_count = ones(sr_inner & ~CUR_HALF);
    wire [   NUMBER_W-1:0] inner_cur_count = ones(sr_inner & CUR_HALF);
    wire [   NUMBER_W-1:0] outer_prev_count = ones(sr_outer & ~CUR_HALF);
    wire [   NUMBER_W-1:0] outer_cur_count = ones(sr_outer & CUR_HALF);

    ahs_tf_pair_enum #(
        .H        (H),
        .OUT_DEPTH(OUT_DEPTH)
    ) u_enum (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg_charge         (cfg_charge),
        .cfg_kappa_max      (cfg_kappa_max),
        .cfg_dz_max         (cfg_dz_max),
        .sr_valid           (sr_valid),
        .sr_kind            (sr_kind),
        .sr_cur_slot        (sr_cur_slot),
        .sr_prev_slot       (sr_prev_slot),
        .sr_seed_prev       (sr_seed_prev),
        .sr_seed_index      (sr_seed_index),
        .sr_inner           (sr_inner),
        .sr_outer           (sr_outer),
        .sr_first_outer     (first_outer),
        .sr_count           (sr_count),
        .sr_inner_prev_count(inner_prev_count),
        .sr_inner_cur_count (inner_cur_count),
        .sr_outer_prev_count(outer_prev_count),
        .sr_outer_cur_count (outer_cur_count),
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
    // Every inner hit left has an outer hit to pair with, the candidate
    // count is the pair count or the cap below it, and a record waits
    // unchanged. Credits come back as fast as items issue, because a clock
    // without a credit only repeats the state of the walk.
    reg         wait_q;
    reg  [69:0] wait_record_q;
    wire [69:0] record = {sr_kind, sr_seed_prev, sr_inner, sr_outer, sr_count, sr_cur_slot, sr_prev_slot};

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
        end
        if (sr_valid && sr_kind == AHS_TF_KIND_TRACK) begin
            assume (sr_count != 4'd0 && {6'd0, sr_count} <= record_pairs);
            for (i = 0; i < 2 * H; i = i + 1) begin
                if (sr_inner[i]) begin
                    assume (outer_of(sr_outer, sr_seed_prev, i[NUMBER_W-1:0]) != {2 * H{1'b0}});
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Tracked pair within the current record
    // ------------------------------------------------------------------------
    reg           held_q;
    reg           held_prev_q;
    reg [2*H-1:0] held_inner_q;
    reg [2*H-1:0] held_outer_q;
    reg           held_whole_q;
    reg [    1:0] issued_q;

    wire tracked_fire = u_enum.fire_pair && (u_enum.inner_number == track_inner_q)
        && (u_enum.outer_number == track_outer_q);
    wire tracked_in_record = held_inner_q[track_inner_q]
        && outer_of(held_outer_q, held_prev_q, track_inner_q)[track_outer_q];
    wire record_end = u_enum.fire && u_enum.last_item && (u_enum.cur_kind_q == AHS_TF_KIND_TRACK);
    wire [1:0] issued_now = issued_q + {1'b0, tracked_fire};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            held_q   <= 1'b0;
            issued_q <= 2'd0;
        end else begin
            if (tracked_fire && issued_q != 2'd3) begin
                issued_q <= issued_now;
            end
            if (u_enum.load) begin
                held_q       <= (sr_kind == AHS_TF_KIND_TRACK);
                held_prev_q  <= sr_seed_prev;
                held_inner_q <= sr_inner;
                held_outer_q <= sr_outer;
                held_whole_q <= ({6'd0, sr_count} == record_pairs);
                issued_q     <= 2'd0;
            end else if (record_end) begin
                held_q <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // State of the walk against the record held
    // ------------------------------------------------------------------------
    // The pairs left are the outer hits left for the lowest inner hit left,
    // and every outer hit of each higher inner hit.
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

    function [NUMBER_W-1:0] lowest;
        input [2*H-1:0] bits;
        reg seen;
        integer position;
        begin
            seen   = 1'b0;
            lowest = {NUMBER_W{1'b0}};
            for (position = 0; position < 2 * H; position = position + 1) begin
                if (bits[position] && !seen) begin
                    lowest = position[NUMBER_W-1:0];
                end
                seen = seen || bits[position];
            end
        end
    endfunction

    reg [         9:0] pairs_left;
    reg [NUMBER_W-1:0] inner_now;
    reg                tracked_left;

    always @(*) begin
        inner_now    = lowest(u_enum.inner_q);
        pairs_left   = ones(u_enum.outer_q);
        tracked_left = (track_inner_q == inner_now) && u_enum.outer_q[track_outer_q];
        for (i = 0; i < 2 * H; i = i + 1) begin
            if (u_enum.inner_q[i] && (i[NUMBER_W-1:0] != inner_now)) begin
                pairs_left = pairs_left + ones(outer_of(held_outer_q, held_prev_q, i[NUMBER_W-1:0]));
                if (track_inner_q == i[NUMBER_W-1:0]) begin
                    tracked_left = outer_of(held_outer_q, held_prev_q, i[NUMBER_W-1:0])[track_outer_q];
                end
            end
        end
    end

    always @(*) begin
        if (rst_n && started_q && held_q) begin
            assert (u_enum.inner_q != {2 * H{1'b0}});
            assert (u_enum.inner_q == (held_inner_q & from_lowest(u_enum.inner_q)));
            assert (u_enum.outer_q != {2 * H{1'b0}});
            assert (u_enum.outer_q == (outer_of(held_outer_q, held_prev_q, inner_now) & from_lowest(u_enum.outer_q)));
            assert (u_enum.outer_all_q == held_outer_q);
            assert (u_enum.seed_prev_q == held_prev_q);
            assert (u_enum.inner_groups_q == u_enum.group_flags(u_enum.inner_q));
            assert (u_enum.outer_groups_q == u_enum.group_flags(u_enum.outer_q));
            assert (u_enum.left_q != 4'd0);
            assert ({6'd0, u_enum.left_q} <= pairs_left);
            if (held_whole_q) begin
                assert ({6'd0, u_enum.left_q} == pairs_left);
            end
            assert (issued_q == {1'b0, tracked_in_record && !tracked_left});
        end
    end

    always @(*) begin
        if (rst_n && started_q) begin
            assert (held_q == (u_enum.cur_valid_q && u_enum.cur_kind_q == AHS_TF_KIND_TRACK));
            if (u_enum.fire_pair) begin
                assert (held_inner_q[u_enum.inner_number]);
                assert (outer_of(held_outer_q, held_prev_q, u_enum.inner_number)[u_enum.outer_number]);
            end
            assert (issued_now <= 2'd1);
            if (record_end && held_whole_q && tracked_in_record) begin
                assert (issued_now == 2'd1);
            end
        end
    end

`ifdef TF_REACH
    // A whole record of three pairs or more, of a seed in B - 1, that issues
    // the tracked pair last, and a capped record
    reg [3:0] pairs_fired_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pairs_fired_q <= 4'd0;
        end else if (u_enum.load) begin
            pairs_fired_q <= 4'd0;
        end else if (u_enum.fire_pair && pairs_fired_q != 4'hF) begin
            pairs_fired_q <= pairs_fired_q + 4'd1;
        end
    end

    always @(*) begin
        if (rst_n && started_q) begin
            cover (record_end && held_whole_q && held_prev_q && tracked_fire && (pairs_fired_q >= 4'd3));
            cover (record_end && !held_whole_q);
        end
    end
`endif

endmodule
