// ============================================================================
// ahs_tf_scan_fv.sv : exactly-once mask and candidate count proof
// ============================================================================
// Bound into the seed scan. The record that stage 2 forms from a seed's
// match vectors must hold every pair that the exactly-once rule allows and
// no other, and the candidate count must be the smaller of the pair count
// and CAND_MAX.
module ahs_tf_scan_fv #(
    parameter H = 8
) (
    input wire               clk,
    input wire               rst_n,
    input wire               r1_valid,
    input wire [        1:0] r1_kind,
    input wire               r1_seed_prev,
    input wire [        3:0] r1_cand_max,
    input wire [    2*H-1:0] r1_inner,
    input wire [    2*H-1:0] r1_outer,
    input wire               r2_valid,
    input wire [        1:0] r2_kind,
    input wire               r2_seed_prev,
    input wire [    2*H-1:0] r2_inner,
    input wire [    2*H-1:0] r2_outer,
    input wire [    2*H-1:0] r2_first_outer,
    input wire [        3:0] r2_count
);

    localparam [2*H-1:0] CUR_HALF = {{H{1'b1}}, {H{1'b0}}};
    localparam [1:0] KIND_TRACK = 2'd0;

    integer i;
    integer o;

    // ------------------------------------------------------------------------
    // Stage 1 values of the record now in stage 2
    // ------------------------------------------------------------------------
    reg           started_q = 1'b0;
    reg [    3:0] cand_max_q;
    reg [2*H-1:0] inner_q;
    reg [2*H-1:0] outer_q;
    reg           seed_prev_q;
    reg [    1:0] kind_q;

    always @(posedge clk) begin
        started_q   <= 1'b1;
        cand_max_q  <= r1_cand_max;
        inner_q     <= r1_inner;
        outer_q     <= r1_outer;
        seed_prev_q <= r1_seed_prev;
        kind_q      <= r1_kind;
    end

    always @(*) begin
        assume (rst_n == started_q);
        assume (r1_cand_max != 4'd0);
    end

    // ------------------------------------------------------------------------
    // Pairs allowed by the rule, and pairs the record gives the enumerator
    // ------------------------------------------------------------------------
    // A seed of B - 1 never pairs an inner and an outer hit of B - 1. The
    // enumerator pairs each inner hit of the record with every outer hit,
    // only those of B for an inner hit of B - 1 when the seed lies in B - 1.
    reg         allowed;
    reg         given;
    reg         pairs_match;
    reg         inner_fed;
    reg [  9:0] pairs;
    reg [  4:0] inner_prev;
    reg [  4:0] inner_cur;
    reg [  4:0] outer_prev;
    reg [  4:0] outer_cur;
    reg         first_seen;
    reg [2*H-1:0] first_expected;

    always @(*) begin
        pairs_match    = 1'b1;
        inner_fed      = 1'b1;
        pairs          = 10'd0;
        first_seen     = 1'b0;
        first_expected = r2_outer;
        for (i = 0; i < 2 * H; i = i + 1) begin
            if (r2_inner[i] && !first_seen) begin
                first_expected = (r2_seed_prev && i < H) ? (r2_outer & CUR_HALF) : r2_outer;
                first_seen     = 1'b1;
            end
            if (r2_inner[i] && (((r2_seed_prev && i < H) ? (r2_outer & CUR_HALF) : r2_outer) == {2 * H{1'b0}})) begin
                inner_fed = 1'b0;
            end
            for (o = 0; o < 2 * H; o = o + 1) begin
                allowed = inner_q[i] && outer_q[o] && !(seed_prev_q && i < H && o < H);
                given   = r2_inner[i] && r2_outer[o] && !(r2_seed_prev && i < H && o < H);
                pairs_match = pairs_match && (allowed == given);
            end
        end

        // pair count of the stage 1 vectors, from their counts per half
        inner_prev = 5'd0;
        inner_cur  = 5'd0;
        outer_prev = 5'd0;
        outer_cur  = 5'd0;
        for (i = 0; i < H; i = i + 1) begin
            inner_prev = inner_prev + {4'd0, inner_q[i]};
            inner_cur  = inner_cur + {4'd0, inner_q[H+i]};
            outer_prev = outer_prev + {4'd0, outer_q[i]};
            outer_cur  = outer_cur + {4'd0, outer_q[H+i]};
        end
        pairs = {5'd0, inner_cur} * {5'd0, outer_prev + outer_cur}
            + {5'd0, inner_prev} * {5'd0, seed_prev_q ? outer_cur : outer_prev + outer_cur};
    end

    always @(*) begin
        if (rst_n && started_q && r2_valid && r2_kind == KIND_TRACK) begin
            assert (pairs_match);
            assert (r2_seed_prev == seed_prev_q && r2_kind == kind_q);
            assert (r2_first_outer == first_expected);
            assert ({6'd0, r2_count} == ((pairs > {6'd0, cand_max_q}) ? {6'd0, cand_max_q} : pairs));
            if (r2_count != 4'd0) begin
                assert (inner_fed);
            end
        end
    end

`ifdef TF_REACH
    // A record of a seed in B - 1 that lost inner hits to the mask, and a
    // capped record
    always @(*) begin
        if (rst_n && started_q && r2_valid && r2_kind == KIND_TRACK) begin
            cover (r2_seed_prev && (r2_inner != inner_q) && (r2_count != 4'd0));
            cover (pairs > {6'd0, cand_max_q});
        end
    end
`endif

endmodule

bind ahs_tf_seed_scan ahs_tf_scan_fv #(
    .H(H)
) u_scan_fv (
    .clk           (clk),
    .rst_n         (rst_n),
    .r1_valid      (r1_valid_q),
    .r1_kind       (r1_kind_q),
    .r1_seed_prev  (r1_seed_prev_q),
    .r1_cand_max   (r1_cand_max_q),
    .r1_inner      (r1_inner_q),
    .r1_outer      (r1_outer_q),
    .r2_valid      (r2_valid_q),
    .r2_kind       (r2_kind_q),
    .r2_seed_prev  (r2_seed_prev_q),
    .r2_inner      (r2_inner_q),
    .r2_outer      (r2_outer_q),
    .r2_first_outer(r2_first_outer_q),
    .r2_count      (r2_count_q)
);
