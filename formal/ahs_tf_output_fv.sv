// ============================================================================
// ahs_tf_output_fv.sv : credit, packet order and output progress proofs
// ============================================================================
// The pair enumerator, a fit stand-in of the same latency and the output
// unit. Seed records, entries and step records are free inputs that follow
// the record order of the seed scan.
module ahs_tf_output_fv #(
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
    input wire [      2*H-1:0] sr_first_outer,
    input wire [          3:0] sr_count,
    input wire [  $clog2(H):0] sr_inner_prev_count,
    input wire [  $clog2(H):0] sr_inner_cur_count,
    input wire [  $clog2(H):0] sr_outer_prev_count,
    input wire [  $clog2(H):0] sr_outer_cur_count,
    input wire [         15:0] sr_seeds,

    input wire [       1:0] cfg_charge,
    input wire [      31:0] cfg_kappa_max,
    input wire [      31:0] cfg_dz_max,
    input wire [      15:0] cfg_ratio_phi,
    input wire [      15:0] cfg_ratio_z,
    input wire [4*H*16-1:0] win_in_phi,
    input wire [4*H*16-1:0] win_in_z,
    input wire [4*H*16-1:0] win_mid_phi,
    input wire [4*H*16-1:0] win_mid_z,
    input wire [4*H*16-1:0] win_out_phi,
    input wire [4*H*16-1:0] win_out_z,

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

    input wire        free_reject,
    input wire [95:0] free_results,
    input wire [47:0] free_counts,

    input wire m_axis_tready,
    input wire track_start
);

    `include "ahs_tf_defs.vh"

    localparam CREDIT_W = $clog2(OUT_DEPTH) + 1;
    localparam LEVEL_W  = $clog2(OUT_DEPTH) + 1;
    localparam [31:0] DEPTH = OUT_DEPTH;

    // ------------------------------------------------------------------------
    // Units
    // ------------------------------------------------------------------------
    wire                   sr_pop;
    wire                   fit_credit;
    wire                   out_credit;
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
    wire [           15:0] ev_cut_pairs;
    wire                   enum_idle;
    wire                   fo_valid;
    wire [            1:0] fo_kind;
    wire [           95:0] fo_word;
    wire [            2:0] fo_prev;
    wire [           31:0] fo_kappa;
    wire [           31:0] fo_tanl;
    wire [           31:0] fo_dz;
    wire [          181:0] fo_step;
    wire                   fit_idle;
    wire                   m_axis_tvalid;
    wire [          255:0] m_axis_tdata;
    wire [           31:0] m_axis_tkeep;
    wire                   m_axis_tlast;
    wire [            1:0] m_axis_tuser;

    ahs_tf_pair_enum #(
        .H        (H),
        .OUT_DEPTH(OUT_DEPTH)
    ) u_enum (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg_charge         (cfg_charge),
        .cfg_kappa_max      (cfg_kappa_max),
        .cfg_dz_max         (cfg_dz_max),
        .cfg_ratio_phi      (cfg_ratio_phi),
        .cfg_ratio_z        (cfg_ratio_z),
        .win_in_phi         (win_in_phi),
        .win_in_z           (win_in_z),
        .win_mid_phi        (win_mid_phi),
        .win_mid_z          (win_mid_z),
        .win_out_phi        (win_out_phi),
        .win_out_z          (win_out_z),
        .sr_valid           (sr_valid),
        .sr_kind            (sr_kind),
        .sr_cur_slot        (sr_cur_slot),
        .sr_prev_slot       (sr_prev_slot),
        .sr_seed_prev       (sr_seed_prev),
        .sr_seed_index      (sr_seed_index),
        .sr_inner           (sr_inner),
        .sr_outer           (sr_outer),
        .sr_first_outer     (sr_first_outer),
        .sr_count           (sr_count),
        .sr_inner_prev_count(sr_inner_prev_count),
        .sr_inner_cur_count (sr_inner_cur_count),
        .sr_outer_prev_count(sr_outer_prev_count),
        .sr_outer_cur_count (sr_outer_cur_count),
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
        .ev_cut_pairs       (ev_cut_pairs),
        .enum_idle          (enum_idle)
    );

    ahs_tf_fit_free u_fit (
        .clk         (clk),
        .rst_n       (rst_n),
        .fi_valid    (fi_valid),
        .fi_kind     (fi_kind),
        .fi_word     (fi_word),
        .fi_prev     (fi_prev),
        .fi_x        (fi_x),
        .fi_y        (fi_y),
        .fi_z        (fi_z),
        .fi_step     (fi_step),
        .fo_valid    (fo_valid),
        .fo_kind     (fo_kind),
        .fo_word     (fo_word),
        .fo_prev     (fo_prev),
        .fo_kappa    (fo_kappa),
        .fo_tanl     (fo_tanl),
        .fo_dz       (fo_dz),
        .fo_step     (fo_step),
        .fit_credit  (fit_credit),
        .fit_idle    (fit_idle),
        .free_reject (free_reject),
        .free_results(free_results),
        .free_counts (free_counts)
    );

    ahs_tf_track_out #(
        .OUT_DEPTH(OUT_DEPTH)
    ) u_out (
        .clk          (clk),
        .rst_n        (rst_n),
        .fo_valid     (fo_valid),
        .fo_kind      (fo_kind),
        .fo_word      (fo_word),
        .fo_prev      (fo_prev),
        .fo_kappa     (fo_kappa),
        .fo_tanl      (fo_tanl),
        .fo_dz        (fo_dz),
        .fo_step      (fo_step),
        .out_credit   (out_credit),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser)
    );

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg started_q = 1'b0;

    always @(posedge clk) begin
        started_q <= 1'b1;
    end

    always @(*) begin
        assume (rst_n == started_q);
    end

    // ------------------------------------------------------------------------
    // Seed records in the order of the scan
    // ------------------------------------------------------------------------
    // A record waits unchanged until popped. Steps come as a header with a
    // CAND_MAX of 1 to 15, seeds with at least one inner hit, and a trailer.
    reg           record_wait_q;
    reg  [   1:0] record_kind_q;
    reg  [   3:0] record_count_q;
    reg  [2*H-1:0] record_inner_q;
    reg         record_step_q;
    reg  [29:0] headers_issued_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            record_wait_q    <= 1'b0;
            record_kind_q    <= 2'd0;
            record_count_q   <= 4'd0;
            record_step_q    <= 1'b0;
            headers_issued_q <= 30'd0;
        end else begin
            record_wait_q  <= sr_valid && !sr_pop;
            record_kind_q  <= sr_kind;
            record_count_q <= sr_count;
            record_inner_q <= sr_inner;
            if (sr_pop) begin
                record_step_q <= (sr_kind != AHS_TF_KIND_TRAILER);
            end
            if (u_enum.fire_header) begin
                headers_issued_q <= headers_issued_q + 30'd1;
            end
        end
    end

    always @(*) begin
        if (record_wait_q) begin
            assume (sr_valid && sr_kind == record_kind_q && sr_count == record_count_q && sr_inner == record_inner_q);
        end
        if (sr_valid) begin
            assume (sr_kind != 2'd3);
            assume ((sr_kind == AHS_TF_KIND_HEADER) == !record_step_q);
            if (sr_kind == AHS_TF_KIND_TRACK) begin
                assume (sr_inner != {2 * H{1'b0}});
            end
            if (sr_kind == AHS_TF_KIND_HEADER) begin
                assume (sr_count != 4'd0);
            end
        end

        // steps are numbered in issue order
        if (u_enum.fire_header) begin
            assume (rec_seq == headers_issued_q);
        end
    end

    // ------------------------------------------------------------------------
    // Items between issue and credit return
    // ------------------------------------------------------------------------
    reg [7:0] fit_items;
    integer   stage;

    always @(*) begin
        fit_items = 8'd0;
        for (stage = 1; stage <= 23; stage = stage + 1) begin
            fit_items = fit_items + {7'd0, u_fit.stage_valid[stage]};
        end
    end

    wire [7:0] in_flight = {7'd0, u_enum.e1_valid_q} + {7'd0, fi_valid} + fit_items + {7'd0, fo_valid}
        + {7'd0, fit_credit} + {{(8 - LEVEL_W) {1'b0}}, u_out.fifo_level} + {7'd0, m_axis_tvalid}
        + {7'd0, out_credit};

    // ------------------------------------------------------------------------
    // Output packets
    // ------------------------------------------------------------------------
    reg        out_packet_q;
    reg [29:0] headers_sent_q;

    wire beat_fire = m_axis_tvalid && m_axis_tready;
    wire beat_header = (m_axis_tuser == AHS_TF_BEAT_HEADER);
    wire beat_trailer = (m_axis_tuser == AHS_TF_BEAT_TRAILER);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            out_packet_q   <= 1'b0;
            headers_sent_q <= 30'd0;
        end else if (beat_fire) begin
            if (beat_header) begin
                out_packet_q   <= 1'b1;
                headers_sent_q <= headers_sent_q + 30'd1;
            end else if (beat_trailer) begin
                out_packet_q <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Credits and the output FIFO
    // ------------------------------------------------------------------------
    always @(*) begin
        if (rst_n && started_q) begin
            assert ({{(32 - CREDIT_W) {1'b0}}, u_enum.credit_q} + {24'd0, in_flight} == DEPTH);
            assert ({{(32 - LEVEL_W) {1'b0}}, u_out.fifo_level} <= DEPTH);
            assert (u_out.wr_ptr == u_out.rd_ptr + u_out.fifo_level[LEVEL_W-2:0]);
            if (u_out.fifo_push) begin
                assert ({{(32 - LEVEL_W) {1'b0}}, u_out.fifo_level} != DEPTH);
            end
            if (u_enum.fire) begin
                assert (u_enum.credit_q != {CREDIT_W{1'b0}});
            end
        end
    end

    // ------------------------------------------------------------------------
    // Narrowing: entry layout, lane stages and reserved group entries
    // ------------------------------------------------------------------------
    localparam VECTOR_W = (2 * H > 32) ? 2 * H : 32;
    localparam ENTRY_W = 2 + 2 + 2 + 1 + $clog2(H) + $clog2(H) + 1 + VECTOR_W + AHS_TF_CAND_W;
    localparam GROUP_AW = $clog2(AHS_TF_GROUP_DEPTH);
    localparam LANE = AHS_TF_NARROW_DEPTH - 2;
    localparam HEAD_STAGES = 4;
    localparam LANE_KIND_AT = AHS_TF_CAND_W + 2 * AHS_TF_WIN_W + 2 + $clog2(H) + 1 + $clog2(H) + 1 + 2 + 2;

    function [1:0] lane_kind;
        input integer stage;
        begin
            lane_kind = (stage <= HEAD_STAGES) ?
                u_enum.u_narrow.u_lane_head.g_flops.line_q[stage-1][LANE_KIND_AT+:2] :
                u_enum.u_narrow.u_lane_tail.g_flops.line_q[stage-HEAD_STAGES-1][LANE_KIND_AT+:2];
        end
    endfunction

    function [3:0] lane_cand;
        input integer stage;
        begin
            lane_cand = (stage <= HEAD_STAGES) ?
                u_enum.u_narrow.u_lane_head.g_flops.line_q[stage-1][2*AHS_TF_WIN_W+:AHS_TF_CAND_W] :
                u_enum.u_narrow.u_lane_tail.g_flops.line_q[stage-HEAD_STAGES-1][2*AHS_TF_WIN_W+:AHS_TF_CAND_W];
        end
    endfunction

    function lane_first;
        input integer stage;
        begin
            lane_first = (stage <= HEAD_STAGES) ?
                u_enum.u_narrow.u_lane_head.g_flops.line_q[stage-1][AHS_TF_CAND_W+2*AHS_TF_WIN_W+1] :
                u_enum.u_narrow.u_lane_tail.g_flops.line_q[stage-HEAD_STAGES-1][AHS_TF_CAND_W+2*AHS_TF_WIN_W+1];
        end
    endfunction

    reg [GROUP_AW+1:0] lane_items;
    integer            lane_stage;

    always @(*) begin
        lane_items = {(GROUP_AW + 2) {1'b0}};
        for (lane_stage = 0; lane_stage < LANE; lane_stage = lane_stage + 1) begin
            lane_items = lane_items + {{(GROUP_AW + 1) {1'b0}}, u_enum.u_narrow.lane_valid_q[lane_stage]};
        end
    end

    // Every item in the lane or the group FIFO holds one reserved entry, and
    // every group waiting in the FIFO has a candidate
    reg [GROUP_AW-1:0] group_entry;
    integer            group_ahead;

    always @(*) begin
        if (rst_n && started_q) begin
            for (group_ahead = 0; group_ahead < AHS_TF_GROUP_DEPTH; group_ahead = group_ahead + 1) begin
                group_entry = u_enum.u_narrow.fifo_rd_q + group_ahead[GROUP_AW-1:0];
                if (group_ahead < LANE) begin
                    if (u_enum.u_narrow.lane_valid_q[group_ahead] && lane_kind(group_ahead + 1) == AHS_TF_KIND_HEADER) begin
                        assert (lane_cand(group_ahead + 1) != 4'd0);
                    end
                end
                if (group_ahead < u_enum.u_narrow.fifo_used_q) begin
                    assert (u_enum.u_narrow.u_groups.mem[group_entry][ENTRY_W-1-:2] != AHS_TF_KIND_TRACK
                        || u_enum.u_narrow.u_groups.mem[group_entry][AHS_TF_CAND_W-1:0] != 4'd0);
                end
            end
            assert (u_enum.u_narrow.fifo_wr_q == u_enum.u_narrow.fifo_rd_q + u_enum.u_narrow.fifo_used_q[GROUP_AW-1:0]);
            assert (u_enum.u_narrow.fifo_used_q <= AHS_TF_GROUP_DEPTH);
            assert ({1'b0, u_enum.u_narrow.reserved_q} == lane_items + {1'b0, u_enum.u_narrow.fifo_used_q});
            assert (u_enum.u_narrow.room_q == (u_enum.u_narrow.reserved_q != AHS_TF_GROUP_DEPTH));
            assert (u_enum.u_narrow.reserved_q <= AHS_TF_GROUP_DEPTH);
            assert (u_enum.u_narrow.cand_max_q != 4'd0);
            assert (u_enum.u_narrow.rec_inner_groups_q == u_enum.u_narrow.group_flags(u_enum.u_narrow.rec_inner_q));
            if (u_enum.cur_valid_q) begin
                assert (u_enum.outer_groups_q == u_enum.group_flags(u_enum.outer_q));
            end
            if (u_enum.u_narrow.rec_valid_q && u_enum.u_narrow.rec_kind_q == AHS_TF_KIND_HEADER) begin
                assert (u_enum.u_narrow.rec_payload_q[2*AHS_TF_WIN_W+:AHS_TF_CAND_W] != 4'd0);
            end
        end
    end

`ifdef TF_ORDER
    // ------------------------------------------------------------------------
    // Packet order
    // ------------------------------------------------------------------------
    // Every place between the enumerator and the stream carries a shadow of
    // the stream state after the items issued up to it: a packet open flag
    // and the number of headers. Each place must follow from the place
    // ahead of it by its own item, and the output register from the beats
    // sent, so markers alternate and headers leave in step order. Step
    // numbers are compared in their low seven bits, which is exact because
    // the credits keep at most OUT_DEPTH items in flight.
    localparam PTR_W  = $clog2(OUT_DEPTH);
    localparam PLACES = 26;

    reg  [        7:0] shadow_q      [0:PLACES-1];
    reg  [        7:0] shadow_fifo_q [0:OUT_DEPTH-1];
    reg                issue_open_q;
    reg                order_ok;
    reg  [        7:0] older;
    reg  [        7:0] expected;
    reg                item_valid    [0:PLACES-1];
    reg  [        1:0] item_kind     [0:PLACES-1];
    reg  [        6:0] item_seq      [0:PLACES-1];
    reg  [        7:0] head_older;
    reg  [PTR_W-1:0]   tail;
    reg  [PTR_W-1:0]   offset;
    integer            place;
    integer            entry;

    wire [7:0] issue_state = {issue_open_q, headers_issued_q[6:0]};
    wire [7:0] sent_state = {out_packet_q, headers_sent_q[6:0]};

    // State after one item, and whether the item may follow that state
    function [7:0] after;
        input [7:0] state;
        input [1:0] kind;
        begin
            after = state;
            if (kind == AHS_TF_KIND_HEADER) begin
                after = {1'b1, state[6:0] + 7'd1};
            end else if (kind == AHS_TF_KIND_TRAILER) begin
                after = {1'b0, state[6:0]};
            end
        end
    endfunction

    function fits;
        input [7:0] state;
        input [1:0] kind;
        input [6:0] seq;
        begin
            if (kind == AHS_TF_KIND_HEADER) begin
                fits = !state[7] && (seq == state[6:0]);
            end else begin
                fits = state[7] && (kind != 2'd3);
            end
        end
    endfunction

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            issue_open_q <= 1'b0;
        end else if (u_enum.fire_header) begin
            issue_open_q <= 1'b1;
        end else if (u_enum.fire && u_enum.cur_kind_q == AHS_TF_KIND_TRAILER) begin
            issue_open_q <= 1'b0;
        end
    end

    wire [7:0] issue_next = u_enum.fire ? after(issue_state, u_enum.cur_kind_q) : issue_state;

    // ------------------------------------------------------------------------
    // Step order through the narrowing
    // ------------------------------------------------------------------------
    // From the state after the items issued, the item in the issue stage,
    // the group FIFO from its head, the lane from its oldest stage and the
    // record stage must each fit the state left by the items ahead of them,
    // and the state after the record stage is that after the records popped.
    function kind_fits;
        input open;
        input [1:0] kind;
        begin
            kind_fits = (kind == AHS_TF_KIND_HEADER) ? !open : (open && kind != 2'd3);
        end
    endfunction

    function kind_after;
        input open;
        input [1:0] kind;
        begin
            kind_after = (kind == AHS_TF_KIND_HEADER) ? 1'b1 : (kind == AHS_TF_KIND_TRAILER) ? 1'b0 : open;
        end
    endfunction

    reg                narrow_ok;
    reg                narrow_open;
    reg [         1:0] walk_kind;
    reg [GROUP_AW-1:0] walk_entry;
    integer            walk;

    always @(*) begin
        narrow_ok   = 1'b1;
        narrow_open = issue_open_q;
        if (u_enum.cur_valid_q) begin
            narrow_ok   = narrow_ok && kind_fits(narrow_open, u_enum.cur_kind_q);
            narrow_open = kind_after(narrow_open, u_enum.cur_kind_q);
        end
        for (walk = 0; walk < AHS_TF_GROUP_DEPTH; walk = walk + 1) begin
            walk_entry = u_enum.u_narrow.fifo_rd_q + walk[GROUP_AW-1:0];
            walk_kind  = u_enum.u_narrow.u_groups.mem[walk_entry][ENTRY_W-1-:2];
            if (walk < u_enum.u_narrow.fifo_used_q) begin
                narrow_ok   = narrow_ok && kind_fits(narrow_open, walk_kind);
                narrow_open = kind_after(narrow_open, walk_kind);
            end
        end
        for (walk = LANE; walk >= 1; walk = walk - 1) begin
            if (u_enum.u_narrow.lane_valid_q[walk-1]) begin
                narrow_ok   = narrow_ok && kind_fits(narrow_open, lane_kind(walk));
                narrow_open = kind_after(narrow_open, lane_kind(walk));
            end
        end
        if (u_enum.u_narrow.rec_valid_q) begin
            narrow_ok   = narrow_ok && kind_fits(narrow_open, u_enum.u_narrow.rec_kind_q);
            narrow_open = kind_after(narrow_open, u_enum.u_narrow.rec_kind_q);
        end
    end


    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (place = 0; place < PLACES; place = place + 1) begin
                shadow_q[place] <= 8'd0;
            end
        end else begin
            shadow_q[0] <= issue_next;
            for (place = 1; place < PLACES; place = place + 1) begin
                shadow_q[place] <= shadow_q[place-1];
            end
        end
    end

    always @(posedge clk) begin
        if (u_out.fifo_push) begin
            shadow_fifo_q[u_out.wr_ptr] <= shadow_q[PLACES-1];
        end
    end

    // places: entry read stage, fit input, 23 fit stages, fit output
    always @(*) begin
        item_valid[0] = u_enum.e1_valid_q;
        item_kind[0]  = u_enum.e1_kind_q;
        item_seq[0]   = u_enum.e1_step_q[AHS_TF_SH_SEQ_LSB+:7];
        item_valid[1] = fi_valid;
        item_kind[1]  = fi_kind;
        item_seq[1]   = fi_step[AHS_TF_SH_SEQ_LSB+:7];
        for (place = 2; place < 25; place = place + 1) begin
            item_valid[place] = u_fit.stage_valid[place-1];
            item_kind[place]  = u_fit.stage_kind[place-1];
            item_seq[place]   = u_fit.stage_step[place-1][AHS_TF_SH_SEQ_LSB+:7];
        end
        item_valid[25] = fo_valid;
        item_kind[25]  = fo_kind;
        item_seq[25]   = fo_step[AHS_TF_SH_SEQ_LSB+:7];
    end

    always @(*) begin
        order_ok = (shadow_q[0] == issue_state);

        // output register
        head_older = sent_state;
        if (m_axis_tvalid) begin
            order_ok = order_ok && (m_axis_tlast == beat_trailer)
                && fits(sent_state, m_axis_tuser == 2'd1 ? AHS_TF_KIND_HEADER :
                        m_axis_tuser == 2'd2 ? AHS_TF_KIND_TRAILER :
                        m_axis_tuser == 2'd0 ? AHS_TF_KIND_TRACK : 2'd3, m_axis_tdata[96+:7]);
            head_older = after(sent_state, beat_header ? AHS_TF_KIND_HEADER :
                               beat_trailer ? AHS_TF_KIND_TRAILER : AHS_TF_KIND_TRACK);
        end

        // FIFO entries, each against the one ahead of it
        for (entry = 0; entry < OUT_DEPTH; entry = entry + 1) begin
            offset = entry[PTR_W-1:0] - u_out.rd_ptr;
            if ({1'b0, offset} < u_out.fifo_level) begin
                older = (entry[PTR_W-1:0] == u_out.rd_ptr) ? head_older : shadow_fifo_q[entry[PTR_W-1:0]-1'b1];
                expected = after(older, u_out.g_slice[1].u_fifo_ram.mem[entry][55:54]);
                order_ok = order_ok && (shadow_fifo_q[entry] == expected)
                    && fits(older, u_out.g_slice[1].u_fifo_ram.mem[entry][55:54],
                            u_out.g_slice[0].u_fifo_ram.mem[entry][AHS_TF_SH_SEQ_LSB+:7]);
            end
        end

        // places before the FIFO, each against the one ahead of it
        tail = u_out.wr_ptr - 1'b1;
        for (place = 0; place < PLACES; place = place + 1) begin
            if (place < PLACES - 1) begin
                older = shadow_q[place+1];
            end else if (u_out.fifo_level != 0) begin
                older = shadow_fifo_q[tail];
            end else begin
                older = head_older;
            end
            expected = item_valid[place] ? after(older, item_kind[place]) : older;
            order_ok = order_ok && (shadow_q[place] == expected)
                && (!item_valid[place] || fits(older, item_kind[place], item_seq[place]));
        end

        if (rst_n && started_q) begin
            assert (order_ok);

            // the items between the records popped and the issue stage
            // follow the step order too
            assert (narrow_ok);
            assert (narrow_open == record_step_q);
            if (m_axis_tvalid) begin
                assert (out_packet_q == !beat_header);
                if (beat_header) begin
                    assert (m_axis_tdata[96+:7] == headers_sent_q[6:0]);
                end
            end
        end
    end
`endif

`ifndef TF_PROGRESS
`ifdef TF_REACH
    // A whole packet with a track leaves, and the credits run out
    reg track_sent_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            track_sent_q <= 1'b0;
        end else if (beat_fire && (m_axis_tuser == AHS_TF_BEAT_DATA)) begin
            track_sent_q <= 1'b1;
        end
    end

    always @(*) begin
        if (rst_n && started_q) begin
            cover (beat_fire && beat_trailer && track_sent_q);
            cover (u_enum.cur_valid_q && (u_enum.credit_q == {CREDIT_W{1'b0}}));
        end
    end
`endif
`endif

`ifdef TF_PROGRESS
    // ------------------------------------------------------------------------
    // Progress with the output always ready
    // ------------------------------------------------------------------------
    // The enumerator never waits for a credit, and a trailer marker leaves on
    // the stream exactly LATENCY clocks after it issued. A record, chosen
    // freely as it is taken while nothing earlier is left in the enumerator,
    // is picked on consecutive clocks, a marker issues DEPTH clocks after its
    // take, and a seed with n matching inner hits has issued its last
    // candidate and narrowed its last inner hit no later than n + CAND_MAX -
    // 1 + DEPTH clocks after its take.
    localparam LATENCY = 28;
    localparam NARROW = AHS_TF_NARROW_DEPTH;

    reg [LATENCY:1] trailer_issued_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            trailer_issued_q <= {LATENCY{1'b0}};
        end else begin
            trailer_issued_q <= {trailer_issued_q[LATENCY-1:1], sd_valid};
        end
    end

    function [5:0] ones;
        input [2*H-1:0] bits;
        integer position;
        begin
            ones = 6'd0;
            for (position = 0; position < 2 * H; position = position + 1) begin
                ones = ones + {5'd0, bits[position]};
            end
        end
    endfunction

    reg            in_record_q;
    reg  [LANE:1]  record_lane_q;
    reg  [GROUP_AW:0] group_count_q;
    reg            group_cur_q;
    reg  [     1:0] kind_q;
    reg  [     5:0] items_q;
    reg  [     3:0] cand_max_q;
    reg  [     7:0] age_q;
    reg  [     5:0] pushed_q;
    reg  [     5:0] issued_q;
    reg  [     5:0] exited_q;

    wire           tracked = in_record_q || (record_lane_q != {LANE{1'b0}}) || (group_count_q != 0) || group_cur_q;

    // tracked record
    wire           narrow_empty = !u_enum.u_narrow.rec_valid_q && (u_enum.u_narrow.lane_valid_q == {LANE{1'b0}})
        && (u_enum.u_narrow.fifo_used_q == 0) && !u_enum.cur_valid_q;
    wire           start_now = sr_pop && narrow_empty && track_start && !tracked;
    wire           pick = u_enum.u_narrow.pick;
    wire           out_now = u_enum.u_narrow.out_valid;
    wire           push_now = u_enum.u_narrow.push;
    wire           bypass_now = u_enum.u_narrow.bypass;
    wire           issue_load = u_enum.issue_load;
    wire           group_end = u_enum.fire && u_enum.last_item;

    wire           tracked_out = record_lane_q[LANE];
    wire           tracked_push = tracked_out && push_now;
    wire           head_tracked = (group_count_q != 0) || (tracked_push && bypass_now);
    wire           tracked_fire = group_cur_q && u_enum.fire;
    wire [     3:0] pushed_left = (kind_q == AHS_TF_KIND_TRACK) ? u_enum.u_narrow.left : 4'd1;
    wire [     7:0] bound = {2'd0, items_q} + {4'd0, cand_max_q} - 8'd1 + NARROW;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_record_q   <= 1'b0;
            record_lane_q <= {LANE{1'b0}};
            group_count_q <= {(GROUP_AW + 1) {1'b0}};
            group_cur_q   <= 1'b0;
            age_q         <= 8'd0;
            pushed_q      <= 6'd0;
            issued_q      <= 6'd0;
            exited_q      <= 6'd0;
        end else begin
            if (start_now) begin
                in_record_q <= 1'b1;
                kind_q      <= sr_kind;
                items_q     <= (sr_kind == AHS_TF_KIND_TRACK) ? ones(sr_inner) : 6'd1;
                cand_max_q  <= u_enum.u_narrow.cand_max_q;
                age_q       <= 8'd1;
                pushed_q    <= 6'd0;
                issued_q    <= 6'd0;
                exited_q    <= 6'd0;
            end else begin
                if (in_record_q && pick && u_enum.u_narrow.rec_last) begin
                    in_record_q <= 1'b0;
                end
                if (tracked && age_q != 8'hFF) begin
                    age_q <= age_q + 8'd1;
                end
                if (tracked_push) begin
                    pushed_q <= pushed_q + {2'd0, pushed_left};
                end
                if (tracked_out) begin
                    exited_q <= exited_q + 6'd1;
                end
                if (tracked_fire) begin
                    issued_q <= issued_q + 6'd1;
                end
            end
            record_lane_q <= {record_lane_q[LANE-1:1], in_record_q && pick};
            group_count_q <= group_count_q + {{GROUP_AW{1'b0}}, tracked_push && !bypass_now}
                - {{GROUP_AW{1'b0}}, issue_load && (group_count_q != 0)};
            if (issue_load) begin
                group_cur_q <= head_tracked;
            end else if (group_end) begin
                group_cur_q <= 1'b0;
            end
        end
    end

    // Pending candidates of the tracked groups in the FIFO and the issue stage
    reg [     7:0] pending;
    reg [GROUP_AW-1:0] entry;
    integer        ahead;

    reg kinds_ok;

    always @(*) begin
        kinds_ok = 1'b1;
        pending = group_cur_q ? ((kind_q == AHS_TF_KIND_TRACK) ? {4'd0, u_enum.left_q} : 8'd1) : 8'd0;
        for (ahead = 0; ahead < AHS_TF_GROUP_DEPTH; ahead = ahead + 1) begin
            entry = u_enum.u_narrow.fifo_rd_q + ahead[GROUP_AW-1:0];
            kinds_ok = kinds_ok && ((ahead >= group_count_q) || (u_enum.u_narrow.u_groups.mem[entry][ENTRY_W-1-:2] == kind_q));
            if (ahead < group_count_q) begin
                pending = pending + ((kind_q == AHS_TF_KIND_TRACK) ?
                    {4'd0, u_enum.u_narrow.u_groups.mem[entry][AHS_TF_CAND_W-1:0]} : 8'd1);
            end
        end
    end

    always @(*) begin
        assume (m_axis_tready);
        if (rst_n && started_q) begin
            assert ({{(32 - LEVEL_W) {1'b0}}, u_out.fifo_level} <= 32'd1);
            if (u_enum.cur_valid_q) begin
                assert (u_enum.credit_q != {CREDIT_W{1'b0}});
            end
            assert ((m_axis_tvalid && beat_trailer) == trailer_issued_q[LATENCY]);

            // where each trailer issued in the last LATENCY clocks is now
            assert ((u_enum.e1_valid_q && u_enum.e1_kind_q == AHS_TF_KIND_TRAILER) == trailer_issued_q[1]);
            assert ((fi_valid && fi_kind == AHS_TF_KIND_TRAILER) == trailer_issued_q[2]);
            for (stage = 1; stage <= 23; stage = stage + 1) begin
                assert ((u_fit.stage_valid[stage] && u_fit.stage_kind[stage] == AHS_TF_KIND_TRAILER)
                    == trailer_issued_q[stage+2]);
            end
            assert ((fo_valid && fo_kind == AHS_TF_KIND_TRAILER) == trailer_issued_q[26]);
            assert ((u_out.fifo_level != 0 && u_out.head_kind == AHS_TF_KIND_TRAILER) == trailer_issued_q[27]);
            if (u_enum.cur_valid_q && u_enum.cur_kind_q == AHS_TF_KIND_TRACK) begin
                assert (u_enum.left_q != 4'd0);
            end

            // the tracked record
            if (tracked) begin
                assert (age_q <= bound);
                assert (cand_max_q != 4'd0);
                if (kind_q == AHS_TF_KIND_TRACK && (in_record_q || (record_lane_q != {LANE{1'b0}}))) begin
                    assert (cand_max_q == u_enum.u_narrow.cand_max_q);
                end
                if (kind_q != AHS_TF_KIND_TRACK) begin
                    assert (items_q == 6'd1);
                end
                assert (kind_q != 2'd3);
                assert (items_q != 6'd0 && items_q <= 2 * H);
                assert ({2'd0, pushed_q} == {2'd0, issued_q} + pending);
                assert (issued_q <= pushed_q);
                assert ({2'd0, exited_q} == ((age_q <= NARROW - 1) ? 8'd0 :
                                             (age_q - NARROW + 1 >= {2'd0, items_q}) ? {2'd0, items_q} :
                                             age_q - NARROW + 1));
                if (tracked_out) begin
                    assert (u_enum.u_narrow.out_first == (exited_q == 6'd0));
                end
                if (kind_q == AHS_TF_KIND_TRACK && exited_q != 6'd0 && (in_record_q || (record_lane_q != {LANE{1'b0}}))) begin
                    assert (u_enum.u_narrow.taken_q == pushed_q[3:0]);
                end
                if ({2'd0, items_q} + NARROW - 8'd1 <= age_q) begin
                    assert (exited_q == items_q);
                end
                if (exited_q == 6'd0) begin
                    assert (pushed_q == 6'd0 && issued_q == 6'd0);
                end
                assert (pushed_q <= ((kind_q == AHS_TF_KIND_TRACK) ? {2'd0, cand_max_q} : 6'd1));
                assert (group_count_q <= u_enum.u_narrow.fifo_used_q);
                assert ({1'b0, group_count_q} + {5'd0, group_cur_q} <= exited_q);
                if (in_record_q || (record_lane_q != {LANE{1'b0}})) begin
                    assert (group_count_q == u_enum.u_narrow.fifo_used_q);
                end
                if (in_record_q) begin
                    assert (u_enum.u_narrow.lane_valid_q == record_lane_q);
                end
                assert (kinds_ok);
                if (in_record_q) begin
                    assert (u_enum.u_narrow.rec_valid_q && u_enum.u_narrow.rec_kind_q == kind_q);
                    assert (u_enum.u_narrow.room_q);
                    assert (u_enum.u_narrow.rec_first_q == (age_q == 8'd1));
                    if (kind_q == AHS_TF_KIND_TRACK) begin
                        assert ({2'd0, items_q} == age_q - 8'd1 + {2'd0, ones(u_enum.u_narrow.rec_inner_q)});
                        assert (ones(u_enum.u_narrow.rec_inner_q) != 6'd0);
                    end else begin
                        assert (age_q == 8'd1);
                    end
                    if (age_q == 8'd1) begin
                        assert (record_lane_q == {LANE{1'b0}} && u_enum.u_narrow.lane_valid_q == {LANE{1'b0}});
                        assert (u_enum.u_narrow.fifo_used_q == 0 && !u_enum.cur_valid_q);
                    end
                end
                // picks on consecutive clocks from age 1, nothing earlier behind them
                for (stage = 1; stage <= LANE; stage = stage + 1) begin
                    if (record_lane_q[stage]) begin
                        assert (u_enum.u_narrow.lane_valid_q[stage-1]);
                        assert (lane_kind(stage) == kind_q);
                        assert (lane_first(stage) == ({24'd0, age_q} == stage + 1));
                    end
                    if ({24'd0, age_q} >= stage + 1 && {24'd0, age_q} <= {26'd0, items_q} + stage) begin
                        assert (record_lane_q[stage]);
                    end else begin
                        assert (!record_lane_q[stage]);
                    end
                    if ({24'd0, age_q} < stage + 1) begin
                        assert (!u_enum.u_narrow.lane_valid_q[stage-1]);
                    end
                end
                // every group ahead of the issue stage's head is tracked
                if (age_q <= NARROW - 1) begin
                    // the first item leaves the lane at age NARROW - 1
                    assert (group_count_q == 0 && !group_cur_q && !u_enum.cur_valid_q);
                    assert (u_enum.u_narrow.fifo_used_q == 0);
                end
                if (group_count_q != 0) begin
                    assert (group_cur_q);
                end
                assert (group_cur_q == u_enum.cur_valid_q);
                if (group_cur_q) begin
                    assert (u_enum.cur_kind_q == kind_q);
                end
                // after the last inner hit, the issue stage works on the
                // tracked groups without a gap until they are issued
                if ({2'd0, items_q} + NARROW - 8'd1 <= age_q) begin
                    assert (!in_record_q && record_lane_q == {LANE{1'b0}});
                    assert (age_q + pending <= bound + 8'd1);
                    if (pending != 8'd0) begin
                        assert (group_cur_q);
                    end
                end
                if (kind_q != AHS_TF_KIND_TRACK) begin
                    assert (age_q <= NARROW);
                    if (tracked_fire) begin
                        assert (age_q == NARROW);
                    end
                end
            end else begin
                assert (group_count_q == 0 && !group_cur_q);
            end
        end
    end

`ifdef TF_REACH
    // A seed whose last candidate issues one clock inside its bound, a
    // marker issuing DEPTH clocks after its take, and a seed of several
    // inner hits whose every pair is cut
    always @(*) begin
        if (rst_n && started_q && tracked) begin
            cover (kind_q == AHS_TF_KIND_TRACK && tracked_fire && u_enum.last_item && pending == 8'd1
                   && age_q + 8'd1 >= bound && cand_max_q >= 4'd2);
            cover (kind_q == AHS_TF_KIND_TRAILER && tracked_fire);
            cover (kind_q == AHS_TF_KIND_TRACK && items_q >= 6'd3 && tracked_out && exited_q + 6'd1 == items_q
                   && pushed_q == 6'd0 && !push_now);
        end
    end
`endif
`endif

endmodule
