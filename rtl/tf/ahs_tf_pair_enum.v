// ============================================================================
// ahs_tf_pair_enum.v : pair cut, candidates, step markers and output credits
// ============================================================================
module ahs_tf_pair_enum #(
    parameter H         = 32,
    parameter OUT_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // cuts, sampled with each step header
    input wire [ 1:0] cfg_charge,
    input wire [31:0] cfg_kappa_max,
    input wire [31:0] cfg_dz_max,

    // ratios, written only while idle
    input wire [15:0] cfg_ratio_phi,
    input wire [15:0] cfg_ratio_z,

    // window fields of the store
    input wire [4*H*16-1:0] win_in_phi,
    input wire [4*H*16-1:0] win_in_z,
    input wire [4*H*16-1:0] win_mid_phi,
    input wire [4*H*16-1:0] win_mid_z,
    input wire [4*H*16-1:0] win_out_phi,
    input wire [4*H*16-1:0] win_out_z,

    // seed records of the scan
    input  wire                 sr_valid,
    input  wire [          1:0] sr_kind,
    input  wire [          1:0] sr_cur_slot,
    input  wire [          1:0] sr_prev_slot,
    input  wire                 sr_seed_prev,
    input  wire [$clog2(H)-1:0] sr_seed_index,
    input  wire [      2*H-1:0] sr_inner,
    input  wire [      2*H-1:0] sr_outer,
    input  wire [      2*H-1:0] sr_first_outer,
    input  wire [          3:0] sr_count,
    input  wire [  $clog2(H):0] sr_inner_prev_count,
    input  wire [  $clog2(H):0] sr_inner_cur_count,
    input  wire [  $clog2(H):0] sr_outer_prev_count,
    input  wire [  $clog2(H):0] sr_outer_cur_count,
    input  wire [         15:0] sr_seeds,
    output wire                 sr_pop,

    // credits returned by the fit and the output
    input wire fit_credit,
    input wire out_credit,

    // entry reads, inner in the low slice
    output wire [        3*2-1:0] rd_slot,
    output wire [3*$clog2(H)-1:0] rd_index,
    input  wire [       3*16-1:0] rd_x,
    input  wire [       3*16-1:0] rd_y,
    input  wire [       3*16-1:0] rd_z,
    input  wire [       3*32-1:0] rd_word,

    // step record reads
    output wire [     1:0] rec_slot,
    input  wire [     7:0] rec_epoch,
    input  wire [    29:0] rec_bucket,
    input  wire [    31:0] rec_skipped,
    input  wire [    29:0] rec_seq,
    input  wire            rec_adjacent,
    input  wire            rec_lost,
    input  wire [ 3*7-1:0] rec_taken,
    input  wire [3*16-1:0] rec_drop,
    input  wire [  16-1:0] rec_unused,

    // step end to the store
    output wire       sd_valid,
    output wire [1:0] sd_slot,

    // items to the fit
    output reg         fi_valid,
    output reg [  1:0] fi_kind,
    output reg [ 95:0] fi_word,
    output reg [  2:0] fi_prev,
    output reg [ 47:0] fi_x,
    output reg [ 47:0] fi_y,
    output reg [ 47:0] fi_z,
    output reg [181:0] fi_step,

    output wire        ev_cand,
    output wire [15:0] ev_cap_drops,
    output wire [15:0] ev_cut_pairs,
    output wire        enum_idle
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam INDEX_W   = $clog2(H);
    localparam NUMBER_W  = INDEX_W + 1;
    localparam CREDIT_W  = $clog2(OUT_DEPTH) + 1;
    localparam GROUP_W   = 8;
    localparam BIT_IW    = 3;
    localparam GROUPS    = 2 * H / GROUP_W;
    localparam GROUP_IW  = NUMBER_W - BIT_IW;

    localparam integer         OUT_DEPTH_I  = OUT_DEPTH;
    localparam [CREDIT_W-1:0]  CREDIT_RESET = OUT_DEPTH_I[CREDIT_W-1:0];
    // verilog_format: on

    `include "ahs_tf_walk.vh"

    function [15:0] add_saturate;
        input [15:0] count;
        input [15:0] step;
        reg [16:0] sum;
        begin
            sum          = {1'b0, count} + {1'b0, step};
            add_saturate = sum[16] ? 16'hFFFF : sum[15:0];
        end
    endfunction

    // ------------------------------------------------------------------------
    // Pair cut and cap
    // ------------------------------------------------------------------------
    wire                     head_valid;
    wire [              1:0] head_kind;
    wire [              1:0] head_cur_slot;
    wire [              1:0] head_prev_slot;
    wire                     head_seed_prev;
    wire [      INDEX_W-1:0] head_seed_index;
    wire [     NUMBER_W-1:0] head_inner_number;
    wire [          2*H-1:0] head_vector;
    wire [             31:0] head_counts;
    wire [AHS_TF_CAND_W-1:0] head_left;
    wire                     issue_load;
    wire                     narrow_idle;

    ahs_tf_pair_narrow #(
        .H(H)
    ) u_narrow (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_ratio_phi    (cfg_ratio_phi),
        .cfg_ratio_z      (cfg_ratio_z),
        .win_in_phi       (win_in_phi),
        .win_in_z         (win_in_z),
        .win_mid_phi      (win_mid_phi),
        .win_mid_z        (win_mid_z),
        .win_out_phi      (win_out_phi),
        .win_out_z        (win_out_z),
        .sr_valid         (sr_valid),
        .sr_kind          (sr_kind),
        .sr_cur_slot      (sr_cur_slot),
        .sr_prev_slot     (sr_prev_slot),
        .sr_seed_prev     (sr_seed_prev),
        .sr_seed_index    (sr_seed_index),
        .sr_inner         (sr_inner),
        .sr_outer         (sr_outer),
        .sr_count         (sr_count),
        .sr_seeds         (sr_seeds),
        .sr_pop           (sr_pop),
        .head_valid       (head_valid),
        .head_kind        (head_kind),
        .head_cur_slot    (head_cur_slot),
        .head_prev_slot   (head_prev_slot),
        .head_seed_prev   (head_seed_prev),
        .head_seed_index  (head_seed_index),
        .head_inner_number(head_inner_number),
        .head_vector      (head_vector),
        .head_counts      (head_counts),
        .head_left        (head_left),
        .head_take        (issue_load),
        .ev_cap_drops     (ev_cap_drops),
        .ev_cut_pairs     (ev_cut_pairs),
        .narrow_idle      (narrow_idle)
    );

    // ------------------------------------------------------------------------
    // Issue stage : one item per clock with a credit
    // ------------------------------------------------------------------------
    reg                      cur_valid_q;
    reg  [              1:0] cur_kind_q;
    reg  [              1:0] cur_slot_q;
    reg  [              1:0] prev_slot_q;
    reg                      seed_prev_q;
    reg  [      INDEX_W-1:0] seed_index_q;
    reg  [     NUMBER_W-1:0] inner_number_q;
    reg  [          2*H-1:0] outer_q;
    reg  [       GROUPS-1:0] outer_groups_q;
    reg  [AHS_TF_CAND_W-1:0] left_q;
    reg  [             31:0] counts_q;
    reg  [     CREDIT_W-1:0] credit_q;
    reg  [             15:0] step_cands_q;

    wire                     fire;
    wire                     fire_pair;
    wire                     fire_header;
    wire                     last_item;
    wire [       GROUPS-1:0] outer_group;
    wire [      GROUP_W-1:0] outer_bits;
    wire [      GROUP_W-1:0] outer_bit;
    wire [       GROUPS-1:0] outer_groups_rest;
    wire [     NUMBER_W-1:0] outer_number;
    wire [             15:0] cands_base;

    assign fire = cur_valid_q && (credit_q != {CREDIT_W{1'b0}});
    assign fire_pair = fire && (cur_kind_q == AHS_TF_KIND_TRACK);
    assign fire_header = fire && (cur_kind_q == AHS_TF_KIND_HEADER);
    assign last_item = (cur_kind_q != AHS_TF_KIND_TRACK) || (left_q == {{(AHS_TF_CAND_W - 1) {1'b0}}, 1'b1});
    assign issue_load = head_valid && (!cur_valid_q || (fire && last_item));

    // Lowest outer number left in the group
    assign outer_group = lowest_group(outer_groups_q);
    assign outer_bits = group_bits(outer_q, outer_group);
    assign outer_bit = lowest_bit(outer_bits);
    assign outer_groups_rest = (outer_bits == outer_bit) ? (outer_groups_q & ~outer_group) : outer_groups_q;
    assign outer_number = {encode_group(outer_group), encode_bit(outer_bit)};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cur_valid_q    <= 1'b0;
            cur_kind_q     <= AHS_TF_KIND_HEADER;
            cur_slot_q     <= 2'd0;
            prev_slot_q    <= 2'd0;
            seed_prev_q    <= 1'b0;
            seed_index_q   <= {INDEX_W{1'b0}};
            inner_number_q <= {NUMBER_W{1'b0}};
            outer_q        <= {2 * H{1'b0}};
            outer_groups_q <= {GROUPS{1'b0}};
            left_q         <= {AHS_TF_CAND_W{1'b0}};
            counts_q       <= 32'd0;
        end else if (issue_load) begin
            cur_valid_q    <= 1'b1;
            cur_kind_q     <= head_kind;
            cur_slot_q     <= head_cur_slot;
            prev_slot_q    <= head_prev_slot;
            seed_prev_q    <= head_seed_prev;
            seed_index_q   <= head_seed_index;
            inner_number_q <= head_inner_number;
            outer_q        <= head_vector;
            outer_groups_q <= group_flags(head_vector);
            left_q         <= head_left;
            counts_q       <= head_counts;
        end else if (fire && last_item) begin
            cur_valid_q <= 1'b0;
        end else if (fire_pair) begin
            outer_q        <= outer_q & ~bit_mask(outer_group, outer_bit);
            outer_groups_q <= outer_groups_rest;
            left_q         <= left_q - {{(AHS_TF_CAND_W - 1) {1'b0}}, 1'b1};
        end
    end

    // One credit per free output FIFO entry. Both returns can arrive in the
    // clock of an issue.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            credit_q <= CREDIT_RESET;
        end else begin
            credit_q <= credit_q - {{(CREDIT_W - 1) {1'b0}}, fire} + {{(CREDIT_W - 1) {1'b0}}, fit_credit}
                + {{(CREDIT_W - 1) {1'b0}}, out_credit};
        end
    end

    // Candidates of the step for the trailer
    assign cands_base = fire_header ? 16'd0 : step_cands_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            step_cands_q <= 16'd0;
        end else begin
            step_cands_q <= add_saturate(cands_base, {15'd0, fire_pair});
        end
    end

    // ------------------------------------------------------------------------
    // Step records of the markers, cuts sampled with the header
    // ------------------------------------------------------------------------
    reg [AHS_TF_STEP_W-1:0] step_record;

    always @(*) begin
        step_record = {AHS_TF_STEP_W{1'b0}};
        if (cur_kind_q == AHS_TF_KIND_HEADER) begin
            step_record[AHS_TF_SH_EPOCH_LSB+:AHS_TF_EPOCH_W]   = rec_epoch;
            step_record[AHS_TF_SH_BUCKET_LSB+:AHS_TF_BUCKET_W] = rec_bucket;
            step_record[AHS_TF_SH_SKIP_LSB+:AHS_TF_SKIP_W]     = rec_skipped;
            step_record[AHS_TF_SH_SEQ_LSB+:AHS_TF_SEQ_W]       = rec_seq;
            step_record[AHS_TF_SH_ADJ_BIT]                     = rec_adjacent;
            step_record[AHS_TF_SH_CHARGE_LSB+:AHS_TF_CHARGE_W] = cfg_charge;
            step_record[AHS_TF_SH_KAPPA_LSB+:AHS_TF_CUT_W]     = cfg_kappa_max;
            step_record[AHS_TF_SH_DZ_LSB+:AHS_TF_CUT_W]        = cfg_dz_max;
        end else begin
            step_record[AHS_TF_ST_LOST_BIT] = rec_lost;
            step_record[AHS_TF_ST_TAKEN_IN_LSB+:AHS_TF_TAKEN_W] = rec_taken[0+:AHS_TF_TAKEN_W];
            step_record[AHS_TF_ST_TAKEN_MD_LSB+:AHS_TF_TAKEN_W] = rec_taken[AHS_TF_TAKEN_W+:AHS_TF_TAKEN_W];
            step_record[AHS_TF_ST_TAKEN_OT_LSB+:AHS_TF_TAKEN_W] = rec_taken[2*AHS_TF_TAKEN_W+:AHS_TF_TAKEN_W];
            step_record[AHS_TF_ST_DROP_IN_LSB+:AHS_TF_CNT_W] = rec_drop[0+:AHS_TF_CNT_W];
            step_record[AHS_TF_ST_DROP_MD_LSB+:AHS_TF_CNT_W] = rec_drop[AHS_TF_CNT_W+:AHS_TF_CNT_W];
            step_record[AHS_TF_ST_DROP_OT_LSB+:AHS_TF_CNT_W] = rec_drop[2*AHS_TF_CNT_W+:AHS_TF_CNT_W];
            step_record[AHS_TF_ST_UNUSED_LSB+:AHS_TF_CNT_W] = rec_unused;
            step_record[AHS_TF_ST_SEEDS_LSB+:AHS_TF_CNT_W] = counts_q[0+:AHS_TF_CNT_W];
            step_record[AHS_TF_ST_CANDS_LSB+:AHS_TF_CNT_W] = step_cands_q;
            step_record[AHS_TF_ST_CAP_LSB+:AHS_TF_CNT_W] = counts_q[AHS_TF_CNT_W+:AHS_TF_CNT_W];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 1 : entry addresses
    // ------------------------------------------------------------------------
    reg                      e1_valid_q;
    reg  [              1:0] e1_kind_q;
    reg  [          3*2-1:0] e1_slot_q;
    reg  [    3*INDEX_W-1:0] e1_index_q;
    reg  [              2:0] e1_prev_q;
    reg  [AHS_TF_STEP_W-1:0] e1_step_q;

    wire [              1:0] inner_slot;
    wire [              1:0] middle_slot;
    wire [              1:0] outer_slot;

    assign inner_slot  = inner_number_q[INDEX_W] ? cur_slot_q : prev_slot_q;
    assign middle_slot = seed_prev_q ? prev_slot_q : cur_slot_q;
    assign outer_slot  = outer_number[INDEX_W] ? cur_slot_q : prev_slot_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            e1_valid_q <= 1'b0;
        end else begin
            e1_valid_q <= fire;
        end
    end

    always @(posedge clk) begin
        if (fire) begin
            e1_kind_q  <= cur_kind_q;
            e1_slot_q  <= {outer_slot, middle_slot, inner_slot};
            e1_index_q <= {outer_number[INDEX_W-1:0], seed_index_q, inner_number_q[INDEX_W-1:0]};
            e1_prev_q  <= {!outer_number[INDEX_W], seed_prev_q, !inner_number_q[INDEX_W]};
        end
        if (fire && (cur_kind_q != AHS_TF_KIND_TRACK)) begin
            e1_step_q <= step_record;
        end
    end

    assign rd_slot  = e1_slot_q;
    assign rd_index = e1_index_q;
    assign rec_slot = cur_slot_q;

    // The last candidate of the step reads its entries in the clock in which
    // the trailer issues, so the store may release slots from the next clock.
    assign sd_valid = fire && (cur_kind_q == AHS_TF_KIND_TRAILER);
    assign sd_slot  = cur_slot_q;
    assign ev_cand  = e1_valid_q && (e1_kind_q == AHS_TF_KIND_TRACK);

    // ------------------------------------------------------------------------
    // Stage 2 : item to the fit with its entries
    // ------------------------------------------------------------------------
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fi_valid <= 1'b0;
            fi_kind  <= AHS_TF_KIND_HEADER;
        end else begin
            fi_valid <= e1_valid_q;
            if (e1_valid_q) begin
                fi_kind <= e1_kind_q;
            end
        end
    end

    always @(posedge clk) begin
        if (e1_valid_q) begin
            fi_word <= rd_word;
            fi_prev <= (e1_kind_q == AHS_TF_KIND_TRACK) ? e1_prev_q : 3'b000;
            fi_x    <= rd_x;
            fi_y    <= rd_y;
            fi_z    <= rd_z;
            fi_step <= e1_step_q;
        end
    end

    assign enum_idle = narrow_idle && !cur_valid_q && !e1_valid_q && !fi_valid;

    // ------------------------------------------------------------------------
    // Unused record fields
    // ------------------------------------------------------------------------
    // The scan's first outer vector and match counts describe the pairs
    // before the cut, which the narrowing forms again per inner hit.
    wire unused_record = ^{sr_first_outer, sr_inner_prev_count, sr_inner_cur_count, sr_outer_prev_count,
                           sr_outer_cur_count};

endmodule
