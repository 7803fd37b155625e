// ============================================================================
// ahs_tf_pair_enum_cov.sv : pair cut, candidate cap and credit cover points
// ============================================================================
module ahs_tf_pair_enum_cov #(
    parameter H = 32
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 cap_mid_seed,
    input wire                 credit_empty,
    input wire                 item_waiting,
    input wire                 fit_full,
    input wire                 cut_on,
    input wire                 out_track,
    input wire                 out_first,
    input wire                 out_last,
    input wire                 out_seed_prev,
    input wire                 out_inner_prev,
    input wire [$clog2(H)+1:0] narrow_count,
    input wire [$clog2(H)+1:0] match_count,
    input wire [          3:0] left,
    input wire                 marker_fire,
    input wire                 pick_track,
    input wire                 track_waiting,
    input wire                 fire_pair,
    input wire                 issue_load,
    input wire                 same_seed
);

    // ------------------------------------------------------------------------
    // Inner hits of the seed at the cap stage and pairs issued at the issue
    // stage
    // ------------------------------------------------------------------------
    wire  [$clog2(H)+1:0] left_wide = left;
    logic [          7:0] seed_inner_q;
    logic                 seed_kept_q;
    logic                 issued_q;
    logic [          7:0] seed_inner;
    logic                 seed_kept;

    always_comb begin
        seed_inner = (out_first ? 8'd0 : seed_inner_q) + 8'd1;
        seed_kept  = (!out_first && seed_kept_q) || (narrow_count != '0);
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            seed_inner_q <= 8'd0;
            seed_kept_q  <= 1'b0;
            issued_q     <= 1'b0;
        end else begin
            if (out_track) begin
                seed_inner_q <= seed_inner;
                seed_kept_q  <= seed_kept;
            end
            if (fire_pair) begin
                issued_q <= 1'b1;
            end
            if (issue_load && !same_seed) begin
                issued_q <= 1'b0;
            end
        end
    end

    // verilog_format: off
    c_cap_mid_seed :
    cover property (@(posedge clk) disable iff (!rst_n) cap_mid_seed);

    c_credit_zero :
    cover property (@(posedge clk) disable iff (!rst_n) credit_empty && item_waiting);

    c_credit_zero_fit_full :
    cover property (@(posedge clk) disable iff (!rst_n) credit_empty && item_waiting && fit_full);

    // Several matching inner hits, every pair removed by the cut
    c_cut_seed_no_pair :
    cover property (@(posedge clk) disable iff (!rst_n)
        out_track && out_last && cut_on && (seed_inner >= 8'd2) && !seed_kept);

    // The cap falls inside the kept pairs of one inner hit
    c_cut_cap_mid_inner :
    cover property (@(posedge clk) disable iff (!rst_n)
        out_track && cut_on && (left != 4'd0) && (left_wide < narrow_count));

    // Seed and inner hit of B - 1 with a narrowed outer vector
    c_cut_prev_seed_prev_inner :
    cover property (@(posedge clk) disable iff (!rst_n)
        out_track && out_seed_prev && out_inner_prev && (narrow_count != '0) && (narrow_count < match_count));

    c_cut_narrow_at_marker :
    cover property (@(posedge clk) disable iff (!rst_n) cut_on && marker_fire && pick_track);

    c_cut_credit_zero_mid_seed :
    cover property (@(posedge clk) disable iff (!rst_n) cut_on && credit_empty && track_waiting && issued_q);
    // verilog_format: on

endmodule

// The fit's stage valid bits are reached from the top, because the cover
// point joins two units.
bind ahs_tf_top ahs_tf_pair_enum_cov #(
    .H(H)
) u_pair_enum_cov (
    .clk(clk),
    .rst_n(u_pair_enum.rst_n),
    .cap_mid_seed  (u_pair_enum.u_narrow.out_track && (u_pair_enum.u_narrow.cap_drop != '0) && (u_pair_enum.u_narrow.left != '0)),
    .credit_empty(u_pair_enum.credit_q == '0),
    .item_waiting(u_pair_enum.cur_valid_q),
    .fit_full(&u_fit.stage_valid),
    .cut_on((u_pair_enum.cfg_ratio_phi != '0) || (u_pair_enum.cfg_ratio_z != '0)),
    .out_track(u_pair_enum.u_narrow.out_track),
    .out_first(u_pair_enum.u_narrow.out_first),
    .out_last(u_pair_enum.u_narrow.out_last),
    .out_seed_prev(u_pair_enum.u_narrow.out_seed_prev),
    .out_inner_prev(!u_pair_enum.u_narrow.out_inner_number[$clog2(H)]),
    .narrow_count(u_pair_enum.u_narrow.narrow_count),
    .match_count(u_pair_enum.u_narrow.match_count),
    .left(u_pair_enum.u_narrow.left),
    .marker_fire(u_pair_enum.fire && (u_pair_enum.cur_kind_q != 2'd0)),
    .pick_track(u_pair_enum.u_narrow.pick_track),
    .track_waiting(u_pair_enum.cur_valid_q && (u_pair_enum.cur_kind_q == 2'd0)),
    .fire_pair(u_pair_enum.fire_pair),
    .issue_load(u_pair_enum.issue_load),
    .same_seed     (u_pair_enum.cur_valid_q && (u_pair_enum.cur_kind_q == 2'd0)
                    && (u_pair_enum.head_kind == 2'd0) && (u_pair_enum.head_seed_prev == u_pair_enum.seed_prev_q)
                    && (u_pair_enum.head_seed_index == u_pair_enum.seed_index_q))
);
