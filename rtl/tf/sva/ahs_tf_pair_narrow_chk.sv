// ============================================================================
// ahs_tf_pair_narrow_chk.sv : pair cut, cap and group FIFO assertions
// ============================================================================
module ahs_tf_pair_narrow_chk #(
    parameter H           = 32,
    parameter GROUP_DEPTH = 16
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 pick,
    input wire                 push,
    input wire                 drop,
    input wire [          4:0] reserved,
    input wire [          4:0] fifo_used,
    input wire                 out_track,
    input wire [$clog2(H)+1:0] narrow_count,
    input wire [$clog2(H)+1:0] match_count,
    input wire [          3:0] left,
    input wire [          3:0] taken,
    input wire [          3:0] cand_max,
    input wire [         15:0] ratio_phi,
    input wire [         15:0] ratio_z,
    input wire                 lane_header,
    input wire [         31:0] lane_windows,
    input wire [         31:0] pair_windows,
    input wire                 sr_valid,
    input wire [          1:0] sr_kind,
    input wire [          3:0] sr_count,
    input wire                 narrow_idle,
    input wire                 load,
    input wire                 sr_seed_prev,
    input wire [      2*H-1:0] sr_inner,
    input wire [      2*H-1:0] sr_outer,
    input wire                 pick_track,
    input wire                 rec_last,
    input wire [      2*H-1:0] pick_outer,
    input wire [$clog2(H)+1:0] cap_drop,
    input wire [$clog2(H)+1:0] cut_pairs
);

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    reg  armed_q;
    reg  active_q;
    wire checking;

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

    // Cap counts widened to the pair counts
    wire [$clog2(H)+1:0] left_wide = left;
    wire [$clog2(H)+1:0] room_wide = cand_max - taken;

    // ------------------------------------------------------------------------
    // Narrowing pipeline and group FIFO
    // ------------------------------------------------------------------------
    a_reserve_bound :
    assert property (@(posedge clk) disable iff (!checking) reserved <= GROUP_DEPTH && fifo_used <= reserved);

    a_pick_with_room :
    assert property (@(posedge clk) disable iff (!checking) pick |-> reserved < GROUP_DEPTH);

    a_group_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!checking) push |-> fifo_used < GROUP_DEPTH);

    a_push_or_drop :
    assert property (@(posedge clk) disable iff (!checking) !(push && drop));

    a_narrow_subset :
    assert property (@(posedge clk) disable iff (!checking) out_track |-> narrow_count <= match_count);

    a_cap_within_kept :
    assert property (@(posedge clk) disable iff (!checking) out_track |-> left_wide <= narrow_count && taken <= cand_max);

    // A zero ratio on both coordinates keeps every pair of the inner hit
    a_cut_off_keeps_all :
    assert property (@(posedge clk) disable iff (!checking)
        out_track && ratio_phi == 16'd0 && ratio_z == 16'd0 |-> narrow_count == match_count);

    // ------------------------------------------------------------------------
    // Pairs of a record against those of the candidate rule
    // ------------------------------------------------------------------------
    localparam [2*H-1:0] CUR = {{H{1'b1}}, {H{1'b0}}};

    reg  [15:0] record_pairs_q;
    reg  [15:0] picked_q;
    wire [15:0] record_pairs;

    function [15:0] ones;
        input [2*H-1:0] bits;
        integer k;
        begin
            ones = 16'd0;
            for (k = 0; k < 2 * H; k = k + 1) begin
                ones = ones + {15'd0, bits[k]};
            end
        end
    endfunction

    assign record_pairs = ones(
        sr_inner & CUR
    ) * ones(
        sr_outer
    ) + ones(
        sr_inner & ~CUR
    ) * ones(
        sr_seed_prev ? (sr_outer & CUR) : sr_outer
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            record_pairs_q <= 16'd0;
            picked_q       <= 16'd0;
        end else if (load) begin
            record_pairs_q <= (sr_kind == 2'd0) ? record_pairs : 16'd0;
            picked_q       <= 16'd0;
        end else if (pick_track) begin
            picked_q <= picked_q + ones(pick_outer);
        end
    end

    a_record_pairs_picked :
    assert property (@(posedge clk) disable iff (!checking)
        pick_track && rec_last |-> picked_q + ones(
        pick_outer
    ) == record_pairs_q);

    // Every pair of an inner hit is a candidate, a cap drop or a cut pair
    a_item_sum :
    assert property (@(posedge clk) disable iff (!checking) out_track |-> match_count == left_wide + cap_drop + cut_pairs);

    // The cap keeps the first CAND_MAX surviving pairs of the seed
    a_cap_first :
    assert property (@(posedge clk) disable iff (!checking)
        out_track |-> left_wide == ((narrow_count < room_wide) ? narrow_count : room_wide));

    // The pair windows of a step come from its header at the bounds stage
    a_windows_from_header :
    assert property (@(posedge clk) disable iff (!checking) lane_header |=> pair_windows == $past(
        lane_windows
    ));

    // Header records carry CAND_MAX, which is never zero
    a_header_cand_max :
    assert property (@(posedge clk) disable iff (!checking) sr_valid && sr_kind == 2'd1 |-> sr_count != 4'd0);

    a_idle_empty :
    assert property (@(posedge clk) disable iff (!checking) narrow_idle |-> !pick && !push && reserved == 5'd0);

    // Ratios change only while the block is idle, so never under a step
    a_ratio_stable :
    assert property (@(posedge clk) disable iff (!checking) !narrow_idle |-> $stable(
        ratio_phi
    ) && $stable(
        ratio_z
    ));

endmodule

bind ahs_tf_pair_narrow ahs_tf_pair_narrow_chk #(
    .H          (H),
    .GROUP_DEPTH(AHS_TF_GROUP_DEPTH)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pick        (pick),
    .push        (push),
    .drop        (drop),
    .reserved    (reserved_q),
    .fifo_used   (fifo_used_q),
    .out_track   (out_track),
    .narrow_count(narrow_count),
    .match_count (match_count),
    .left        (left),
    .taken       (taken_base),
    .cand_max    (cand_max_q),
    .ratio_phi   (cfg_ratio_phi),
    .ratio_z     (cfg_ratio_z),
    .lane_header (lane_valid_q[3] && (lane_bounds[LANE_W-1-:2] == AHS_TF_KIND_HEADER)),
    .lane_windows(lane_bounds[31:0]),
    .pair_windows({pair_wz_q, pair_wp_q}),
    .sr_valid    (sr_valid),
    .sr_kind     (sr_kind),
    .sr_count    (sr_count),
    .narrow_idle (narrow_idle),
    .load        (load),
    .sr_seed_prev(sr_seed_prev),
    .sr_inner    (sr_inner),
    .sr_outer    (sr_outer),
    .pick_track  (pick_track),
    .rec_last    (rec_last),
    .pick_outer  (pick_outer),
    .cap_drop    (cap_drop),
    .cut_pairs   (cut_pairs)
);
