// ============================================================================
// ahs_tf_fit_chk.sv : fit latency, verdict and range checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
// The latency checks look back over the whole pipeline.
/* verilator lint_off TICKCOUNT */
// Only the count fields of the step record are checked.
/* verilator lint_off UNUSEDSIGNAL */
module ahs_tf_fit_chk #(
    parameter LATENCY = 24
) (
    input wire         clk,
    input wire         rst_n,
    input wire         fi_valid,
    input wire [  1:0] fi_kind,
    input wire         fo_valid,
    input wire [  1:0] fo_kind,
    input wire [181:0] fo_step,
    input wire         fit_credit,
    input wire [  2:0] ev_reject,
    input wire         ev_track,
    input wire         fit_idle,
    input wire [ 22:0] stage_valid,
    input wire [ 33:0] unit_shifted_0,
    input wire [ 33:0] unit_shifted_1,
    input wire [ 33:0] unit_shifted_2,
    input wire [ 33:0] unit_shifted_3,
    input wire [ 36:0] cross_diff,
    input wire [ 35:0] residual_u,
    input wire [ 35:0] residual_v,
    input wire [ 35:0] residual_w,
    input wire [ 33:0] yr_u,
    input wire [ 33:0] yr_v,
    input wire [ 33:0] yr_w,
    input wire [ 34:0] recip_residual,
    input wire [ 33:0] gr
);

    localparam [1:0] KIND_TRACK = 2'd0;
    localparam [1:0] KIND_HEADER = 2'd1;
    localparam [1:0] KIND_TRAILER = 2'd2;
    localparam [15:0] CNT_MAX = 16'hFFFF;
    localparam REJ_K_LSB = 134;
    localparam REJ_DZ_LSB = 150;
    localparam REJ_Q_LSB = 166;
    localparam CANDS_LSB = 102;
    localparam [35:0] THREE_2_34 = 36'hC_0000_0000;

    // stages at which the range checks apply (stage_valid bit = stage - 1)
    localparam STAGE_RESIDUAL = 9;
    localparam STAGE_YR = 11;
    localparam STAGE_UNIT = 13;
    localparam STAGE_CROSS = 16;
    localparam STAGE_RECIP_RESIDUAL = 17;
    localparam STAGE_GR = 19;

    wire out_header = fo_valid && (fo_kind == KIND_HEADER);
    wire out_trailer = fo_valid && (fo_kind == KIND_TRAILER);

    // ------------------------------------------------------------------------
    // Fixed latency, one outcome per item
    // ------------------------------------------------------------------------
    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n) fi_valid |-> ##LATENCY (fo_valid || fit_credit))
    else $error("item did not leave the fit after its fixed latency");

    a_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n) (fo_valid || fit_credit) |-> $past(
        fi_valid, LATENCY
    ))
    else $error("fit output without an item %0d clocks before", LATENCY);

    a_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n) !(fo_valid && fit_credit))
    else $error("item both sent and rejected");

    a_marker_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        fi_valid && (fi_kind != KIND_TRACK) |-> ##LATENCY fo_valid && (fo_kind == $past(
        fi_kind, LATENCY
    )))
    else $error("step marker lost or changed in the fit");

    a_reject_cause :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        ev_reject
    ) && (fit_credit == (|ev_reject)))
    else $error("rejection without exactly one cause");

    a_track_event :
    assert property (@(posedge clk) disable iff (!rst_n) ev_track == (fo_valid && (fo_kind == KIND_TRACK)))
    else $error("track event does not match a track out");

    a_idle :
    assert property (@(posedge clk) disable iff (!rst_n) fit_idle |-> !fo_valid && (stage_valid == 23'd0))
    else $error("fit idle with an item inside");

    // ------------------------------------------------------------------------
    // Step counts: tracks plus rejections equal the candidates
    // ------------------------------------------------------------------------
    logic [15:0] tracks_in;
    logic [15:0] tracks_out;
    logic [15:0] rejects_out [0:2];
    logic [17:0] outcome_sum;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tracks_in <= 16'd0;
        end else if (fi_valid && (fi_kind == KIND_HEADER)) begin
            tracks_in <= 16'd0;
        end else if (fi_valid && (fi_kind == KIND_TRACK) && tracks_in != CNT_MAX) begin
            tracks_in <= tracks_in + 16'd1;
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tracks_out <= 16'd0;
            for (int cause = 0; cause < 3; cause++) rejects_out[cause] <= 16'd0;
        end else if (out_header) begin
            tracks_out <= 16'd0;
            for (int cause = 0; cause < 3; cause++) rejects_out[cause] <= 16'd0;
        end else begin
            if (ev_track && tracks_out != CNT_MAX) tracks_out <= tracks_out + 16'd1;
            for (int cause = 0; cause < 3; cause++) begin
                if (ev_reject[cause] && rejects_out[cause] != CNT_MAX)
                    rejects_out[cause] <= rejects_out[cause] + 16'd1;
            end
        end
    end

    assign outcome_sum = {2'b00, tracks_out} + {2'b00, rejects_out[0]} + {2'b00, rejects_out[1]}
        + {2'b00, rejects_out[2]};

    a_reject_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_trailer |-> (fo_step[REJ_K_LSB+:16] == rejects_out[0]) && (fo_step[REJ_DZ_LSB+:16] == rejects_out[1])
            && (fo_step[REJ_Q_LSB+:16] == rejects_out[2]))
    else $error("trailer rejection counts differ from the rejections of the step");

    a_tracks_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_trailer && (outcome_sum < 18'hFFFF) |-> outcome_sum == {2'b00, $past(
        tracks_in, LATENCY
    )})
    else $error("tracks plus rejections differ from the candidates that entered");

    a_candidates :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_trailer && (fo_step[CANDS_LSB+:16] != CNT_MAX) && (outcome_sum < 18'hFFFF)
            |-> outcome_sum == {2'b00, fo_step[CANDS_LSB+:16]})
    else $error("trailer candidates differ from tracks plus rejections");

    // ------------------------------------------------------------------------
    // Intermediate ranges of the fixed-point steps
    // ------------------------------------------------------------------------
    a_residual_positive :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[STAGE_RESIDUAL-1] |-> (residual_u <= THREE_2_34) && (residual_v <= THREE_2_34)
            && (residual_w <= THREE_2_34))
    else $error("reciprocal square root residual not positive");

    a_rsqrt_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[STAGE_YR-1] |-> !yr_u[33] && !yr_v[33] && !yr_w[33])
    else $error("reciprocal square root beyond 17 bits");

    a_unit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[STAGE_UNIT-1] |-> (unit_shifted_0[33:17] == {17{unit_shifted_0[17]}})
            && (unit_shifted_1[33:17] == {17{unit_shifted_1[17]}})
            && (unit_shifted_2[33:17] == {17{unit_shifted_2[17]}})
            && (unit_shifted_3[33:17] == {17{unit_shifted_3[17]}}))
    else $error("unit chord component beyond 18 bits");

    a_sine_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[STAGE_CROSS-1] |-> (cross_diff[36:33] == {4{cross_diff[33]}}))
    else $error("sine beyond 18 bits");

    a_recip_residual_positive :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[STAGE_RECIP_RESIDUAL-1] |-> !recip_residual[34] || (recip_residual[33:0] == 34'd0))
    else $error("chord sum reciprocal residual not positive");

    a_recip_range :
    assert property (@(posedge clk) disable iff (!rst_n) stage_valid[STAGE_GR-1] |-> !gr[33])
    else $error("chord sum reciprocal beyond 17 bits");

endmodule

bind ahs_tf_fit ahs_tf_fit_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fi_valid      (fi_valid),
    .fi_kind       (fi_kind),
    .fo_valid      (fo_valid),
    .fo_kind       (fo_kind),
    .fo_step       (fo_step),
    .fit_credit    (fit_credit),
    .ev_reject     (ev_reject),
    .ev_track      (ev_track),
    .fit_idle      (fit_idle),
    .stage_valid   (stage_valid),
    .unit_shifted_0(unit_shifted[0]),
    .unit_shifted_1(unit_shifted[1]),
    .unit_shifted_2(unit_shifted[2]),
    .unit_shifted_3(unit_shifted[3]),
    .cross_diff    (cross_diff),
    .residual_u    (u_rsqrt_u.residual_s5),
    .residual_v    (u_rsqrt_v.residual_s5),
    .residual_w    (u_rsqrt_w.residual_s5),
    .yr_u          (u_rsqrt_u.yr_s7),
    .yr_v          (u_rsqrt_v.yr_s7),
    .yr_w          (u_rsqrt_w.yr_s7),
    .recip_residual(u_recip.residual_s3),
    .gr            (u_recip.gr_s5)
);
