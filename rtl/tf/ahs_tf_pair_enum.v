// ============================================================================
// ahs_tf_pair_enum.v : candidate pairs, step markers and output credits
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
    output reg  [15:0] ev_cap_drops,
    output wire        enum_idle
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam INDEX_W  = $clog2(H);
    localparam NUMBER_W = INDEX_W + 1;
    localparam CREDIT_W = $clog2(OUT_DEPTH) + 1;
    localparam PAIR_W   = 2 * INDEX_W + 3;
    localparam GROUP_W  = 8;
    localparam BIT_IW   = 3;
    localparam GROUPS   = 2 * H / GROUP_W;
    localparam GROUP_IW = NUMBER_W - BIT_IW;

    localparam integer        OUT_DEPTH_I  = OUT_DEPTH;
    localparam [CREDIT_W-1:0] CREDIT_RESET = OUT_DEPTH_I[CREDIT_W-1:0];
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Pair walk helpers
    // ------------------------------------------------------------------------
    // The 2H-bit match vectors are walked in groups of GROUP_W bits with a
    // flag per non-empty group, so the lowest set bit is found by two short
    // priority encoders instead of one across all 2H bits.
    function [GROUPS-1:0] group_flags;
        input [2*H-1:0] bits;
        integer group;
        begin
            for (group = 0; group < GROUPS; group = group + 1) begin
                group_flags[group] = |bits[GROUP_W*group+:GROUP_W];
            end
        end
    endfunction

    function [GROUPS-1:0] lowest_group;
        input [GROUPS-1:0] flags;
        reg seen;
        integer group;
        begin
            seen = 1'b0;
            for (group = 0; group < GROUPS; group = group + 1) begin
                lowest_group[group] = flags[group] && !seen;
                seen                = seen || flags[group];
            end
        end
    endfunction

    function [GROUP_W-1:0] lowest_bit;
        input [GROUP_W-1:0] bits;
        reg seen;
        integer position;
        begin
            seen = 1'b0;
            for (position = 0; position < GROUP_W; position = position + 1) begin
                lowest_bit[position] = bits[position] && !seen;
                seen                 = seen || bits[position];
            end
        end
    endfunction

    // Bits of the group selected by a one-hot flag vector
    function [GROUP_W-1:0] group_bits;
        input [2*H-1:0] bits;
        input [GROUPS-1:0] select;
        integer group;
        begin
            group_bits = {GROUP_W{1'b0}};
            for (group = 0; group < GROUPS; group = group + 1) begin
                group_bits = group_bits | (bits[GROUP_W*group+:GROUP_W] & {GROUP_W{select[group]}});
            end
        end
    endfunction

    // The single bit of a group and a position within it
    function [2*H-1:0] bit_mask;
        input [GROUPS-1:0] group_select;
        input [GROUP_W-1:0] bit_select;
        integer group;
        begin
            for (group = 0; group < GROUPS; group = group + 1) begin
                bit_mask[GROUP_W*group+:GROUP_W] = bit_select & {GROUP_W{group_select[group]}};
            end
        end
    endfunction

    function [GROUP_IW-1:0] encode_group;
        input [GROUPS-1:0] one_hot;
        integer bit_index;
        integer group;
        begin
            encode_group = {GROUP_IW{1'b0}};
            for (bit_index = 0; bit_index < GROUP_IW; bit_index = bit_index + 1) begin
                for (group = 0; group < GROUPS; group = group + 1) begin
                    if (((group >> bit_index) & 1) == 1) begin
                        encode_group[bit_index] = encode_group[bit_index] | one_hot[group];
                    end
                end
            end
        end
    endfunction

    function [BIT_IW-1:0] encode_bit;
        input [GROUP_W-1:0] one_hot;
        integer bit_index;
        integer position;
        begin
            encode_bit = {BIT_IW{1'b0}};
            for (bit_index = 0; bit_index < BIT_IW; bit_index = bit_index + 1) begin
                for (position = 0; position < GROUP_W; position = position + 1) begin
                    if (((position >> bit_index) & 1) == 1) begin
                        encode_bit[bit_index] = encode_bit[bit_index] | one_hot[position];
                    end
                end
            end
        end
    endfunction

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
    // Current record and credits
    // ------------------------------------------------------------------------
    reg                 cur_valid_q;
    reg  [         1:0] cur_kind_q;
    reg  [         1:0] cur_slot_q;
    reg  [         1:0] prev_slot_q;
    reg                 seed_prev_q;
    reg  [ INDEX_W-1:0] seed_index_q;
    reg  [     2*H-1:0] inner_q;
    reg  [  GROUPS-1:0] inner_groups_q;
    reg  [     2*H-1:0] outer_all_q;
    reg  [     2*H-1:0] outer_q;
    reg  [  GROUPS-1:0] outer_groups_q;
    reg  [         3:0] left_q;
    reg  [        15:0] seeds_q;
    reg  [CREDIT_W-1:0] credit_q;
    reg  [        15:0] step_cands_q;
    reg  [        15:0] step_caps_q;

    wire                fire;
    wire                fire_pair;
    wire                fire_header;
    wire                last_item;
    wire                load;
    wire [     2*H-1:0] cur_half;
    wire [  GROUPS-1:0] cur_groups;
    wire [  GROUPS-1:0] inner_group;
    wire [ GROUP_W-1:0] inner_bits;
    wire [ GROUP_W-1:0] inner_bit;
    wire [  GROUPS-1:0] inner_groups_rest;
    wire [  GROUPS-1:0] outer_group;
    wire [ GROUP_W-1:0] outer_bits;
    wire [ GROUP_W-1:0] outer_bit;
    wire [  GROUPS-1:0] outer_groups_rest;
    wire                outer_done;
    wire                next_inner_prev;
    wire                reload_cur_only;
    wire [NUMBER_W-1:0] inner_number;
    wire [NUMBER_W-1:0] outer_number;
    wire [        15:0] cands_base;
    wire [        15:0] caps_base;

    assign fire = cur_valid_q && (credit_q != {CREDIT_W{1'b0}});
    assign fire_pair = fire && (cur_kind_q == AHS_TF_KIND_TRACK);
    assign fire_header = fire && (cur_kind_q == AHS_TF_KIND_HEADER);
    assign last_item = (cur_kind_q != AHS_TF_KIND_TRACK) || (left_q == 4'd1);
    assign load = sr_valid && (!cur_valid_q || (fire && last_item));
    assign sr_pop = load;

    // Lowest inner number, then lowest outer number
    assign cur_half = {{H{1'b1}}, {H{1'b0}}};
    assign cur_groups = {{(GROUPS / 2) {1'b1}}, {(GROUPS / 2) {1'b0}}};

    assign inner_group = lowest_group(inner_groups_q);
    assign inner_bits = group_bits(inner_q, inner_group);
    assign inner_bit = lowest_bit(inner_bits);
    assign inner_groups_rest = (inner_bits == inner_bit) ? (inner_groups_q & ~inner_group) : inner_groups_q;
    assign inner_number = {encode_group(inner_group), encode_bit(inner_bit)};

    assign outer_group = lowest_group(outer_groups_q);
    assign outer_bits = group_bits(outer_q, outer_group);
    assign outer_bit = lowest_bit(outer_bits);
    assign outer_groups_rest = (outer_bits == outer_bit) ? (outer_groups_q & ~outer_group) : outer_groups_q;
    assign outer_number = {encode_group(outer_group), encode_bit(outer_bit)};

    // Once the outer hits of an inner hit are used up, the next inner hit
    // takes them again, only those of B when both seed and inner hit lie in
    // B - 1.
    assign outer_done = (outer_groups_rest == {GROUPS{1'b0}});
    assign next_inner_prev = |inner_groups_rest[GROUPS/2-1:0];
    assign reload_cur_only = seed_prev_q && next_inner_prev;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cur_valid_q    <= 1'b0;
            cur_kind_q     <= AHS_TF_KIND_HEADER;
            cur_slot_q     <= 2'd0;
            prev_slot_q    <= 2'd0;
            seed_prev_q    <= 1'b0;
            seed_index_q   <= {INDEX_W{1'b0}};
            inner_q        <= {2 * H{1'b0}};
            inner_groups_q <= {GROUPS{1'b0}};
            outer_all_q    <= {2 * H{1'b0}};
            outer_q        <= {2 * H{1'b0}};
            outer_groups_q <= {GROUPS{1'b0}};
            left_q         <= 4'd0;
            seeds_q        <= 16'd0;
        end else if (load) begin
            cur_valid_q    <= 1'b1;
            cur_kind_q     <= sr_kind;
            cur_slot_q     <= sr_cur_slot;
            prev_slot_q    <= sr_prev_slot;
            seed_prev_q    <= sr_seed_prev;
            seed_index_q   <= sr_seed_index;
            inner_q        <= sr_inner;
            inner_groups_q <= group_flags(sr_inner);
            outer_all_q    <= sr_outer;
            outer_q        <= sr_first_outer;
            outer_groups_q <= group_flags(sr_first_outer);
            left_q         <= sr_count;
            seeds_q        <= sr_seeds;
        end else if (fire && last_item) begin
            cur_valid_q <= 1'b0;
        end else if (fire_pair) begin
            left_q <= left_q - 4'd1;
            if (outer_done) begin
                inner_q <= inner_q & ~bit_mask(inner_group, inner_bit);
                inner_groups_q <= inner_groups_rest;
                outer_q <= reload_cur_only ? (outer_all_q & cur_half) : outer_all_q;
                outer_groups_q <= reload_cur_only ? (group_flags(
                    outer_all_q
                ) & cur_groups) : group_flags(
                    outer_all_q
                );
            end else begin
                outer_q        <= outer_q & ~bit_mask(outer_group, outer_bit);
                outer_groups_q <= outer_groups_rest;
            end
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

    // ------------------------------------------------------------------------
    // Cap drops of each seed, from its match counts
    // ------------------------------------------------------------------------
    // The pairs of a seed are counted in two stages after its load. The
    // trailer issues at the earliest two clocks after the load of the last
    // seed, and its record takes the step's cap drops one stage later still.
    reg                 c1_valid_q;
    reg                 c1_seed_prev_q;
    reg  [         3:0] c1_count_q;
    reg  [NUMBER_W-1:0] c1_inner_prev_q;
    reg  [NUMBER_W-1:0] c1_inner_cur_q;
    reg  [NUMBER_W-1:0] c1_outer_prev_q;
    reg  [NUMBER_W-1:0] c1_outer_cur_q;
    reg                 c2_valid_q;
    reg  [         3:0] c2_count_q;
    reg  [  PAIR_W-1:0] c2_pairs_q;

    wire [  PAIR_W-1:0] outer_all;
    wire [  PAIR_W-1:0] outer_for_prev;
    wire [  PAIR_W-1:0] seed_pairs;
    wire [  PAIR_W-1:0] seed_caps;

    assign outer_all      = {{(PAIR_W - NUMBER_W) {1'b0}}, c1_outer_prev_q} + {{(PAIR_W - NUMBER_W) {1'b0}}, c1_outer_cur_q};
    assign outer_for_prev = c1_seed_prev_q ? {{(PAIR_W - NUMBER_W) {1'b0}}, c1_outer_cur_q} : outer_all;
    assign seed_pairs     = ({{(PAIR_W - NUMBER_W) {1'b0}}, c1_inner_cur_q} * outer_all)
        + ({{(PAIR_W - NUMBER_W) {1'b0}}, c1_inner_prev_q} * outer_for_prev);
    assign seed_caps = c2_pairs_q - {{(PAIR_W - 4) {1'b0}}, c2_count_q};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            c1_valid_q <= 1'b0;
            c2_valid_q <= 1'b0;
        end else begin
            c1_valid_q <= load && (sr_kind == AHS_TF_KIND_TRACK);
            c2_valid_q <= c1_valid_q;
        end
    end

    always @(posedge clk) begin
        c1_seed_prev_q  <= sr_seed_prev;
        c1_count_q      <= sr_count;
        c1_inner_prev_q <= sr_inner_prev_count;
        c1_inner_cur_q  <= sr_inner_cur_count;
        c1_outer_prev_q <= sr_outer_prev_count;
        c1_outer_cur_q  <= sr_outer_cur_count;
        c2_count_q      <= c1_count_q;
        c2_pairs_q      <= seed_pairs;
    end

    // Step counts for the trailer
    assign cands_base = fire_header ? 16'd0 : step_cands_q;
    assign caps_base  = fire_header ? 16'd0 : step_caps_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            step_cands_q <= 16'd0;
            step_caps_q  <= 16'd0;
            ev_cap_drops <= 16'd0;
        end else begin
            step_cands_q <= add_saturate(cands_base, {15'd0, fire_pair});
            step_caps_q <= add_saturate(
                caps_base, c2_valid_q ? {{(16 - PAIR_W) {1'b0}}, seed_caps} : 16'd0
            );
            ev_cap_drops <= c2_valid_q ? {{(16 - PAIR_W) {1'b0}}, seed_caps} : 16'd0;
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
            step_record[AHS_TF_ST_TAKEN_MD_LSB+:AHS_TF_TAKEN_W]    = rec_taken[AHS_TF_TAKEN_W+:AHS_TF_TAKEN_W];
            step_record[AHS_TF_ST_TAKEN_OT_LSB+:AHS_TF_TAKEN_W]    = rec_taken[2*AHS_TF_TAKEN_W+:AHS_TF_TAKEN_W];
            step_record[AHS_TF_ST_DROP_IN_LSB+:AHS_TF_CNT_W] = rec_drop[0+:AHS_TF_CNT_W];
            step_record[AHS_TF_ST_DROP_MD_LSB+:AHS_TF_CNT_W] = rec_drop[AHS_TF_CNT_W+:AHS_TF_CNT_W];
            step_record[AHS_TF_ST_DROP_OT_LSB+:AHS_TF_CNT_W]       = rec_drop[2*AHS_TF_CNT_W+:AHS_TF_CNT_W];
            step_record[AHS_TF_ST_UNUSED_LSB+:AHS_TF_CNT_W] = rec_unused;
            step_record[AHS_TF_ST_SEEDS_LSB+:AHS_TF_CNT_W] = seeds_q;
            step_record[AHS_TF_ST_CANDS_LSB+:AHS_TF_CNT_W] = step_cands_q;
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

    assign inner_slot  = inner_number[INDEX_W] ? cur_slot_q : prev_slot_q;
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
            e1_index_q <= {outer_number[INDEX_W-1:0], seed_index_q, inner_number[INDEX_W-1:0]};
            e1_prev_q  <= {!outer_number[INDEX_W], seed_prev_q, !inner_number[INDEX_W]};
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
            if (e1_kind_q == AHS_TF_KIND_TRAILER) begin
                fi_step[AHS_TF_ST_CAP_LSB+:AHS_TF_CNT_W] <= step_caps_q;
            end
        end
    end

    assign enum_idle = !cur_valid_q && !e1_valid_q && !fi_valid;

endmodule
