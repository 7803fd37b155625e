// ============================================================================
// ahs_tf_fit_free.sv : fit stand-in of equal latency for proofs
// ============================================================================
// Items pass with the latency of the fit. A candidate's outcome and its
// results are free, and so are the rejection counts of a trailer.
module ahs_tf_fit_free (
    input wire clk,
    input wire rst_n,

    input wire         fi_valid,
    input wire [  1:0] fi_kind,
    input wire [ 95:0] fi_word,
    input wire [  2:0] fi_prev,
    input wire [ 47:0] fi_x,
    input wire [ 47:0] fi_y,
    input wire [ 47:0] fi_z,
    input wire [181:0] fi_step,

    output reg          fo_valid,
    output reg  [  1:0] fo_kind,
    output reg  [ 95:0] fo_word,
    output reg  [  2:0] fo_prev,
    output reg  [ 31:0] fo_kappa,
    output reg  [ 31:0] fo_tanl,
    output reg  [ 31:0] fo_dz,
    output reg  [181:0] fo_step,
    output reg          fit_credit,
    output wire         fit_idle,

    input wire        free_reject,
    input wire [95:0] free_results,
    input wire [47:0] free_counts
);

    `include "ahs_tf_defs.vh"

    localparam STAGES = 23;

    reg [STAGES:1] stage_valid;
    reg [     1:0] stage_kind   [1:STAGES];
    reg [   181:0] stage_step   [1:STAGES];
    reg [    98:0] stage_track  [1:STAGES];
    integer        stage;

    wire cut_track = stage_valid[STAGES] && (stage_kind[STAGES] == AHS_TF_KIND_TRACK);

    // unused by the stand-in
    wire unused = ^{fi_x, fi_y, fi_z};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            stage_valid <= {STAGES{1'b0}};
            fo_valid    <= 1'b0;
            fit_credit  <= 1'b0;
        end else begin
            stage_valid <= {stage_valid[STAGES-1:1], fi_valid};
            fo_valid    <= stage_valid[STAGES] && !(cut_track && free_reject);
            fit_credit  <= cut_track && free_reject;
        end
    end

    always @(posedge clk) begin
        stage_kind[1]  <= fi_kind;
        stage_step[1]  <= fi_step;
        stage_track[1] <= {fi_prev, fi_word};
        for (stage = 2; stage <= STAGES; stage = stage + 1) begin
            stage_kind[stage]  <= stage_kind[stage-1];
            stage_step[stage]  <= stage_step[stage-1];
            stage_track[stage] <= stage_track[stage-1];
        end

        fo_kind  <= stage_kind[STAGES];
        fo_word  <= stage_track[STAGES][95:0];
        fo_prev  <= stage_track[STAGES][98:96];
        fo_kappa <= free_results[31:0];
        fo_tanl  <= free_results[63:32];
        fo_dz    <= free_results[95:64];
        fo_step  <= stage_step[STAGES];
        if (stage_kind[STAGES] == AHS_TF_KIND_TRAILER) begin
            fo_step[AHS_TF_ST_REJ_K_LSB+:48] <= free_counts;
        end
    end

    assign fit_idle = !(|stage_valid) && !fo_valid;

endmodule
