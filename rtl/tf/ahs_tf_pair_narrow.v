// ============================================================================
// ahs_tf_pair_narrow.v : pair cut of each inner hit and the candidate cap
// ============================================================================
module ahs_tf_pair_narrow #(
    parameter H = 32
) (
    input wire clk,
    input wire rst_n,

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
    input  wire [          3:0] sr_count,
    input  wire [         15:0] sr_seeds,
    output wire                 sr_pop,

    // groups of candidates of one inner hit, and markers, to the issue
    output wire                 head_valid,
    output wire [          1:0] head_kind,
    output wire [          1:0] head_cur_slot,
    output wire [          1:0] head_prev_slot,
    output wire                 head_seed_prev,
    output wire [$clog2(H)-1:0] head_seed_index,
    output wire [  $clog2(H):0] head_inner_number,
    output wire [      2*H-1:0] head_vector,
    output wire [         31:0] head_counts,
    output wire [          3:0] head_left,
    input  wire                 head_take,

    output reg  [15:0] ev_cap_drops,
    output reg  [15:0] ev_cut_pairs,
    output wire        narrow_idle
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam INDEX_W   = $clog2(H);
    localparam NUMBER_W  = INDEX_W + 1;
    localparam COUNT_W   = NUMBER_W + 1;
    localparam GROUP_W   = 8;
    localparam BIT_IW    = 3;
    localparam GROUPS    = 2 * H / GROUP_W;
    localparam GROUP_IW  = NUMBER_W - BIT_IW;
    localparam PAYLOAD_W = AHS_TF_CAND_W + 2 * AHS_TF_WIN_W;
    localparam LANE_W    = 2 + 2 + 2 + 1 + INDEX_W + NUMBER_W + 1 + 1 + PAYLOAD_W;
    localparam VECTOR_W  = (2 * H > 2 * AHS_TF_CNT_W) ? 2 * H : 2 * AHS_TF_CNT_W;
    localparam ENTRY_W   = 2 + 2 + 2 + 1 + INDEX_W + NUMBER_W + VECTOR_W + AHS_TF_CAND_W;
    localparam FIFO_AW   = $clog2(AHS_TF_GROUP_DEPTH);
    localparam RESERVE_W = FIFO_AW + 1;

    localparam integer         GROUP_I      = AHS_TF_GROUP_DEPTH;
    localparam [RESERVE_W-1:0] RESERVE_FULL = GROUP_I[RESERVE_W-1:0];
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

    // Entry of a slot from a one-hot slot select
    function [15:0] pick16;
        input [4*H*16-1:0] bus;
        input [4*H-1:0] select;
        integer entry;
        begin
            pick16 = 16'd0;
            for (entry = 0; entry < 4 * H; entry = entry + 1) begin
                pick16 = pick16 | (bus[16*entry+:16] & {16{select[entry]}});
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Record stage : one inner hit or marker per clock into the narrowing
    // ------------------------------------------------------------------------
    reg                  rec_valid_q;
    reg  [          1:0] rec_kind_q;
    reg  [          1:0] rec_cur_slot_q;
    reg  [          1:0] rec_prev_slot_q;
    reg  [          3:0] rec_cur_select_q;
    reg  [          3:0] rec_prev_select_q;
    reg                  rec_seed_prev_q;
    reg  [  INDEX_W-1:0] rec_seed_index_q;
    reg  [      4*H-1:0] rec_seed_select_q;
    reg  [      2*H-1:0] rec_inner_q;
    reg  [   GROUPS-1:0] rec_inner_groups_q;
    reg  [      2*H-1:0] rec_outer_q;
    reg                  rec_first_q;
    reg  [PAYLOAD_W-1:0] rec_payload_q;
    reg  [RESERVE_W-1:0] reserved_q;
    reg                  room_q;

    wire                 pick;
    wire                 pick_track;
    wire                 rec_last;
    wire                 load;
    wire [      2*H-1:0] cur_half;
    wire [   GROUPS-1:0] inner_group;
    wire [  GROUP_W-1:0] inner_bits;
    wire [  GROUP_W-1:0] inner_bit;
    wire [   GROUPS-1:0] inner_groups_rest;
    wire [ NUMBER_W-1:0] inner_number;
    wire [      2*H-1:0] inner_one_hot;
    wire [      4*H-1:0] inner_select;
    wire [      2*H-1:0] pick_outer;
    wire [      4*H-1:0] seed_select_next;
    wire [PAYLOAD_W-1:0] payload_next;
    wire                 drop;
    wire [RESERVE_W-1:0] reserved_next;

    assign cur_half = {{H{1'b1}}, {H{1'b0}}};

    assign pick = rec_valid_q && room_q;
    assign pick_track = pick && (rec_kind_q == AHS_TF_KIND_TRACK);

    // Lowest inner number left in the record
    assign inner_group = lowest_group(rec_inner_groups_q);
    assign inner_bits = group_bits(rec_inner_q, inner_group);
    assign inner_bit = lowest_bit(inner_bits);
    assign inner_groups_rest = (inner_bits == inner_bit) ? (rec_inner_groups_q & ~inner_group) : rec_inner_groups_q;
    assign inner_number = {encode_group(inner_group), encode_bit(inner_bit)};
    assign inner_one_hot = bit_mask(inner_group, inner_bit);

    assign rec_last = (rec_kind_q != AHS_TF_KIND_TRACK) || (inner_groups_rest == {GROUPS{1'b0}});
    assign load = sr_valid && (!rec_valid_q || (pick && rec_last));
    assign sr_pop = load;

    // A seed and an inner hit of B - 1 take only outer hits of B
    assign pick_outer = (rec_seed_prev_q && !inner_number[INDEX_W]) ? (rec_outer_q & cur_half) : rec_outer_q;

    // Inner entry in the four slots of the layer
    genvar gs;
    genvar ge;
    generate
        for (gs = 0; gs < AHS_TF_SLOTS; gs = gs + 1) begin : g_slot
            for (ge = 0; ge < H; ge = ge + 1) begin : g_entry
                localparam [1:0] SLOT = gs;
                localparam [INDEX_W-1:0] INDEX = ge;

                assign inner_select[gs*H+ge] = (inner_one_hot[ge] && rec_prev_select_q[gs])
                    || (inner_one_hot[H+ge] && rec_cur_select_q[gs]);
                assign seed_select_next[gs*H+ge] = ((sr_seed_prev ? sr_prev_slot : sr_cur_slot) == SLOT)
                    && (sr_seed_index == INDEX);
            end
        end
    endgenerate

    // Header records carry CAND_MAX and the pair windows, trailers the seeds
    assign payload_next = (sr_kind == AHS_TF_KIND_HEADER) ? {sr_count, sr_outer[AHS_TF_WIN_W-1:0], sr_inner[AHS_TF_WIN_W-1:0]}
        : {{(PAYLOAD_W - AHS_TF_CNT_W) {1'b0}}, sr_seeds};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rec_valid_q        <= 1'b0;
            rec_kind_q         <= AHS_TF_KIND_HEADER;
            rec_cur_slot_q     <= 2'd0;
            rec_prev_slot_q    <= 2'd0;
            rec_cur_select_q   <= 4'b0001;
            rec_prev_select_q  <= 4'b0001;
            rec_seed_prev_q    <= 1'b0;
            rec_seed_index_q   <= {INDEX_W{1'b0}};
            rec_seed_select_q  <= {4 * H{1'b0}};
            rec_inner_q        <= {2 * H{1'b0}};
            rec_inner_groups_q <= {GROUPS{1'b0}};
            rec_outer_q        <= {2 * H{1'b0}};
            rec_first_q        <= 1'b0;
            rec_payload_q      <= {PAYLOAD_W{1'b0}};
        end else if (load) begin
            rec_valid_q        <= 1'b1;
            rec_kind_q         <= sr_kind;
            rec_cur_slot_q     <= sr_cur_slot;
            rec_prev_slot_q    <= sr_prev_slot;
            rec_cur_select_q   <= 4'b0001 << sr_cur_slot;
            rec_prev_select_q  <= 4'b0001 << sr_prev_slot;
            rec_seed_prev_q    <= sr_seed_prev;
            rec_seed_index_q   <= sr_seed_index;
            rec_seed_select_q  <= seed_select_next;
            rec_inner_q        <= sr_inner;
            rec_inner_groups_q <= group_flags(sr_inner);
            rec_outer_q        <= sr_outer;
            rec_first_q        <= 1'b1;
            rec_payload_q      <= payload_next;
        end else if (pick && rec_last) begin
            rec_valid_q <= 1'b0;
        end else if (pick_track) begin
            rec_inner_q        <= rec_inner_q & ~inner_one_hot;
            rec_inner_groups_q <= inner_groups_rest;
            rec_first_q        <= 1'b0;
        end
    end

    // One group FIFO entry is reserved for every item picked until it is
    // dropped or loaded for issue, so the narrowing never stalls.
    assign reserved_next = reserved_q + {{(RESERVE_W - 1) {1'b0}}, pick} - {{(RESERVE_W - 1) {1'b0}}, drop}
        - {{(RESERVE_W - 1) {1'b0}}, head_take};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            reserved_q <= {RESERVE_W{1'b0}};
            room_q     <= 1'b1;
        end else begin
            reserved_q <= reserved_next;
            room_q     <= (reserved_next != RESERVE_FULL);
        end
    end

    // ------------------------------------------------------------------------
    // Narrowing lane and the items beside it
    // ------------------------------------------------------------------------
    // Items leave the lane seven clocks after their pick. The pair windows of
    // a step are taken from its header as it passes the bounds stage.
    localparam LANE_STAGES = AHS_TF_NARROW_DEPTH - 2;
    localparam BOUNDS_STAGE = 4;

    reg  [ LANE_STAGES-1:0] lane_valid_q;
    reg  [AHS_TF_WIN_W-1:0] pair_wp_q;
    reg  [AHS_TF_WIN_W-1:0] pair_wz_q;
    wire [      LANE_W-1:0] lane_in;
    wire [      LANE_W-1:0] lane_bounds;
    wire [      LANE_W-1:0] lane_out;
    wire [         2*H-1:0] narrow_outer;
    wire [     COUNT_W-1:0] narrow_count;
    wire [     COUNT_W-1:0] match_count;

    assign lane_in = {
        rec_kind_q,
        rec_cur_slot_q,
        rec_prev_slot_q,
        rec_seed_prev_q,
        rec_seed_index_q,
        inner_number,
        rec_first_q,
        rec_last,
        rec_payload_q
    };

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lane_valid_q <= {LANE_STAGES{1'b0}};
        end else begin
            lane_valid_q <= {lane_valid_q[LANE_STAGES-2:0], pick};
        end
    end

    ahs_tf_delay #(
        .WIDTH (LANE_W),
        .STAGES(BOUNDS_STAGE)
    ) u_lane_head (
        .clk      (clk),
        .delay_in (lane_in),
        .delay_out(lane_bounds)
    );

    ahs_tf_delay #(
        .WIDTH (LANE_W),
        .STAGES(LANE_STAGES - BOUNDS_STAGE)
    ) u_lane_tail (
        .clk      (clk),
        .delay_in (lane_bounds),
        .delay_out(lane_out)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pair_wp_q <= AHS_TF_WP_PAIR_RESET;
            pair_wz_q <= AHS_TF_WZ_PAIR_RESET;
        end else if (lane_valid_q[BOUNDS_STAGE-1] && (lane_bounds[LANE_W-1-:2] == AHS_TF_KIND_HEADER)) begin
            pair_wp_q <= lane_bounds[0+:AHS_TF_WIN_W];
            pair_wz_q <= lane_bounds[AHS_TF_WIN_W+:AHS_TF_WIN_W];
        end
    end

    ahs_tf_pair_lane #(
        .H(H)
    ) u_lane (
        .clk              (clk),
        .ratio_phi        (cfg_ratio_phi),
        .ratio_z          (cfg_ratio_z),
        .pair_wp          (pair_wp_q),
        .pair_wz          (pair_wz_q),
        .win_in_phi       (win_in_phi),
        .win_in_z         (win_in_z),
        .win_out_phi      (win_out_phi),
        .win_out_z        (win_out_z),
        .pick_inner_select(inner_select),
        .pick_seed_phi    (pick16(win_mid_phi, rec_seed_select_q)),
        .pick_seed_z      (pick16(win_mid_z, rec_seed_select_q)),
        .pick_outer       (pick_outer),
        .pick_prev_select (rec_prev_select_q),
        .pick_cur_select  (rec_cur_select_q),
        .narrow_outer     (narrow_outer),
        .narrow_count     (narrow_count),
        .match_count      (match_count)
    );

    // ------------------------------------------------------------------------
    // Cap stage : candidates of the seed, cap drops and cut pairs
    // ------------------------------------------------------------------------
    wire                     out_valid;
    wire [              1:0] out_kind;
    wire [              1:0] out_cur_slot;
    wire [              1:0] out_prev_slot;
    wire                     out_seed_prev;
    wire [      INDEX_W-1:0] out_seed_index;
    wire [     NUMBER_W-1:0] out_inner_number;
    wire                     out_first;
    wire                     out_last;
    wire [    PAYLOAD_W-1:0] out_payload;
    wire                     out_track;
    reg  [AHS_TF_CAND_W-1:0] cand_max_q;
    reg  [AHS_TF_CAND_W-1:0] cap_left_q;
    wire [AHS_TF_CAND_W-1:0] taken_q;
    reg  [ AHS_TF_CNT_W-1:0] step_caps_q;
    wire [ AHS_TF_CNT_W-1:0] step_caps;
    wire [AHS_TF_CAND_W-1:0] taken_base;
    wire [AHS_TF_CAND_W-1:0] cap_room;
    wire [AHS_TF_CAND_W-1:0] left;
    wire [      COUNT_W-1:0] cap_drop;
    wire [      COUNT_W-1:0] cut_pairs;
    wire                     push;
    reg  [     VECTOR_W-1:0] push_vector;
    wire [     VECTOR_W-1:0] head_wide;
    wire [      ENTRY_W-1:0] push_entry;

    assign out_valid = lane_valid_q[LANE_STAGES-1];
    assign {out_kind, out_cur_slot, out_prev_slot, out_seed_prev, out_seed_index, out_inner_number, out_first,
            out_last, out_payload} = lane_out;
    assign out_track = out_valid && (out_kind == AHS_TF_KIND_TRACK);

    // The room left under the cap is the register, and the count taken is
    // derived from it, so no subtraction lies ahead of the group FIFO bypass.
    assign taken_q = cand_max_q - cap_left_q;
    assign taken_base = out_first ? {AHS_TF_CAND_W{1'b0}} : taken_q;
    assign cap_room = out_first ? cand_max_q : cap_left_q;
    assign left = (narrow_count < {{(COUNT_W - AHS_TF_CAND_W) {1'b0}}, cap_room}) ?
        narrow_count[AHS_TF_CAND_W-1:0] : cap_room;
    assign cap_drop = narrow_count - {{(COUNT_W - AHS_TF_CAND_W) {1'b0}}, left};
    assign cut_pairs = match_count - narrow_count;

    // The step's cap drops are summed from the registered event of the clock
    // before, which keeps the adder off the cap compare. A trailer reads the
    // sum with that last event added.
    assign step_caps = add_saturate(step_caps_q, ev_cap_drops);

    // Inner hits left without a candidate end here
    assign push = out_valid && ((out_kind != AHS_TF_KIND_TRACK) || (left != {AHS_TF_CAND_W{1'b0}}));
    assign drop = out_valid && !push;

    // A trailer carries the step's cap drops and seeds in place of a vector
    always @(*) begin
        push_vector = {VECTOR_W{1'b0}};
        if (out_kind == AHS_TF_KIND_TRACK) begin
            push_vector[2*H-1:0] = narrow_outer;
        end else begin
            push_vector[2*AHS_TF_CNT_W-1:0] = {step_caps, out_payload[AHS_TF_CNT_W-1:0]};
        end
    end
    assign push_entry = {
        out_kind,
        out_cur_slot,
        out_prev_slot,
        out_seed_prev,
        out_seed_index,
        out_inner_number,
        push_vector,
        left
    };

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cand_max_q   <= AHS_TF_CAND_MAX_RESET;
            cap_left_q   <= AHS_TF_CAND_MAX_RESET;
            step_caps_q  <= {AHS_TF_CNT_W{1'b0}};
            ev_cap_drops <= {AHS_TF_CNT_W{1'b0}};
            ev_cut_pairs <= {AHS_TF_CNT_W{1'b0}};
        end else begin
            ev_cap_drops <= out_track ? {{(AHS_TF_CNT_W - COUNT_W) {1'b0}}, cap_drop} : {AHS_TF_CNT_W{1'b0}};
            ev_cut_pairs <= out_track ? {{(AHS_TF_CNT_W - COUNT_W) {1'b0}}, cut_pairs} : {AHS_TF_CNT_W{1'b0}};
            if (out_valid && (out_kind == AHS_TF_KIND_HEADER)) begin
                cand_max_q  <= out_payload[2*AHS_TF_WIN_W+:AHS_TF_CAND_W];
                cap_left_q  <= out_payload[2*AHS_TF_WIN_W+:AHS_TF_CAND_W] - taken_q;
                step_caps_q <= {AHS_TF_CNT_W{1'b0}};
            end else begin
                step_caps_q <= step_caps;
            end
            if (out_track) begin
                cap_left_q <= cand_max_q - taken_base - left;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Group FIFO
    // ------------------------------------------------------------------------
    // An entry that finds the FIFO empty goes straight to the issue stage
    reg  [FIFO_AW-1:0] fifo_wr_q;
    reg  [FIFO_AW-1:0] fifo_rd_q;
    reg  [  FIFO_AW:0] fifo_used_q;
    wire [ENTRY_W-1:0] head_entry;
    wire [ENTRY_W-1:0] fifo_entry;
    wire               fifo_empty;
    wire               fifo_write;
    wire               fifo_read;
    wire               bypass;

    assign fifo_empty = (fifo_used_q == {(FIFO_AW + 1) {1'b0}});
    assign head_valid = !fifo_empty || push;
    assign bypass     = push && fifo_empty && head_take;
    assign fifo_write = push && !bypass;
    assign fifo_read  = head_take && !fifo_empty;
    assign head_entry = fifo_empty ? push_entry : fifo_entry;

    ahs_dc_ram #(
        .DEPTH(AHS_TF_GROUP_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_groups (
        .wr_clk (clk),
        .wr_en  (fifo_write),
        .wr_addr(fifo_wr_q),
        .wr_data(push_entry),
        .rd_addr(fifo_rd_q),
        .rd_data(fifo_entry)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fifo_wr_q   <= {FIFO_AW{1'b0}};
            fifo_rd_q   <= {FIFO_AW{1'b0}};
            fifo_used_q <= {(FIFO_AW + 1) {1'b0}};
        end else begin
            if (fifo_write) begin
                fifo_wr_q <= fifo_wr_q + 1'b1;
            end
            if (fifo_read) begin
                fifo_rd_q <= fifo_rd_q + 1'b1;
            end
            fifo_used_q <= fifo_used_q + {{FIFO_AW{1'b0}}, fifo_write} - {{FIFO_AW{1'b0}}, fifo_read};
        end
    end

    assign {head_kind, head_cur_slot, head_prev_slot, head_seed_prev, head_seed_index, head_inner_number, head_wide,
            head_left} = head_entry;
    assign head_vector = head_wide[2*H-1:0];
    assign head_counts = head_wide[2*AHS_TF_CNT_W-1:0];

    assign narrow_idle = !rec_valid_q && (reserved_q == {RESERVE_W{1'b0}});

    // ------------------------------------------------------------------------
    // Unused record fields
    // ------------------------------------------------------------------------
    wire unused_record = ^{out_last, out_payload[2*AHS_TF_WIN_W-1:AHS_TF_CNT_W]};

endmodule
