// ============================================================================
// ahs_tf_pair_lane_free.sv : narrowing lane stand-in with a free cut
// ============================================================================
// The outer vector of each picked inner hit leaves with the latency of the
// lane, ANDed with a free cut vector, so the proofs hold for any result of
// the prediction arithmetic.
module ahs_tf_pair_lane #(
    parameter H = 32
) (
    input wire clk,

    input wire [15:0] ratio_phi,
    input wire [15:0] ratio_z,
    input wire [15:0] pair_wp,
    input wire [15:0] pair_wz,

    input wire [4*H*16-1:0] win_in_phi,
    input wire [4*H*16-1:0] win_in_z,
    input wire [4*H*16-1:0] win_out_phi,
    input wire [4*H*16-1:0] win_out_z,

    input wire [4*H-1:0] pick_inner_select,
    input wire [   15:0] pick_seed_phi,
    input wire [   15:0] pick_seed_z,
    input wire [2*H-1:0] pick_outer,
    input wire [    3:0] pick_prev_select,
    input wire [    3:0] pick_cur_select,

    output reg [      2*H-1:0] narrow_outer,
    output reg [$clog2(2*H):0] narrow_count,
    output reg [$clog2(2*H):0] match_count
);

    localparam STAGES = 6;
    localparam COUNT_W = $clog2(2 * H) + 1;

    integer stage;

    function [COUNT_W-1:0] ones;
        input [2*H-1:0] bits;
        integer position;
        begin
            ones = {COUNT_W{1'b0}};
            for (position = 0; position < 2 * H; position = position + 1) begin
                ones = ones + {{(COUNT_W - 1) {1'b0}}, bits[position]};
            end
        end
    endfunction

    (* anyseq *) wire [2*H-1:0] free_cut;

    reg [2*H-1:0] outer_q[1:STAGES];

    always @(posedge clk) begin
        outer_q[1] <= pick_outer;
        for (stage = 2; stage <= STAGES; stage = stage + 1) begin
            outer_q[stage] <= outer_q[stage-1];
        end
        narrow_outer <= outer_q[STAGES] & free_cut;
        narrow_count <= ones(outer_q[STAGES] & free_cut);
        match_count  <= ones(outer_q[STAGES]);
    end

    // unused by the stand-in
    wire unused = ^{ratio_phi, ratio_z, pair_wp, pair_wz, win_in_phi, win_in_z, win_out_phi, win_out_z,
                    pick_inner_select, pick_seed_phi, pick_seed_z, pick_prev_select, pick_cur_select};

endmodule
