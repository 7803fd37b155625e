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

    input wire [ 1:0] cfg_charge,
    input wire [31:0] cfg_kappa_max,
    input wire [31:0] cfg_dz_max,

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

    input wire m_axis_tready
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
    // A record waits unchanged until popped. Steps come as a header, seeds
    // with 1 to 15 candidates, and a trailer.
    reg         record_wait_q;
    reg  [ 1:0] record_kind_q;
    reg  [ 3:0] record_count_q;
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
            assume (sr_valid && sr_kind == record_kind_q && sr_count == record_count_q);
        end
        if (sr_valid) begin
            assume (sr_kind != 2'd3);
            assume ((sr_kind == AHS_TF_KIND_HEADER) == !record_step_q);
            if (sr_kind == AHS_TF_KIND_TRACK) begin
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

            // the record held by the enumerator agrees with the records popped
            if (u_enum.cur_valid_q) begin
                assert (u_enum.cur_kind_q != 2'd3);
                assert (issue_open_q == (u_enum.cur_kind_q != AHS_TF_KIND_HEADER));
                assert (record_step_q == (u_enum.cur_kind_q != AHS_TF_KIND_TRAILER));
            end else begin
                assert (issue_open_q == record_step_q);
            end
            if (m_axis_tvalid) begin
                assert (out_packet_q == !beat_header);
                if (beat_header) begin
                    assert (m_axis_tdata[96+:7] == headers_sent_q[6:0]);
                end
            end
        end
    end
`endif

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

`ifdef TF_PROGRESS
    // ------------------------------------------------------------------------
    // Progress with the output always ready
    // ------------------------------------------------------------------------
    // The enumerator never waits for a credit, a record waits at most for
    // the 15 candidates ahead of it, and a trailer marker leaves on the
    // stream exactly LATENCY clocks after it issued.
    localparam LATENCY = 28;

    reg [LATENCY:1] trailer_issued_q;
    reg [      4:0] record_age_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            trailer_issued_q <= {LATENCY{1'b0}};
            record_age_q     <= 5'd0;
        end else begin
            trailer_issued_q <= {trailer_issued_q[LATENCY-1:1], sd_valid};
            record_age_q     <= (sr_valid && !sr_pop) ? record_age_q + 5'd1 : 5'd0;
        end
    end

    always @(*) begin
        assume (m_axis_tready);
        if (rst_n && started_q) begin
            assert ({{(32 - LEVEL_W) {1'b0}}, u_out.fifo_level} <= 32'd1);
            if (u_enum.cur_valid_q) begin
                assert (u_enum.credit_q != {CREDIT_W{1'b0}});
            end
            assert (record_age_q <= 5'd15);
            assert ((m_axis_tvalid && beat_trailer) == trailer_issued_q[LATENCY]);

            // where each trailer issued in the last LATENCY clocks is now
            if (sr_valid && !sr_pop) begin
                assert (u_enum.cur_valid_q && u_enum.cur_kind_q == AHS_TF_KIND_TRACK);
                assert ({1'b0, record_age_q} + {2'd0, u_enum.left_q} <= 6'd15);
            end
            if (u_enum.cur_valid_q && u_enum.cur_kind_q == AHS_TF_KIND_TRACK) begin
                assert (u_enum.left_q != 4'd0);
            end
            assert ((u_enum.e1_valid_q && u_enum.e1_kind_q == AHS_TF_KIND_TRAILER) == trailer_issued_q[1]);
            assert ((fi_valid && fi_kind == AHS_TF_KIND_TRAILER) == trailer_issued_q[2]);
            for (stage = 1; stage <= 23; stage = stage + 1) begin
                assert ((u_fit.stage_valid[stage] && u_fit.stage_kind[stage] == AHS_TF_KIND_TRAILER)
                    == trailer_issued_q[stage+2]);
            end
            assert ((fo_valid && fo_kind == AHS_TF_KIND_TRAILER) == trailer_issued_q[26]);
            assert ((u_out.fifo_level != 0 && u_out.head_kind == AHS_TF_KIND_TRAILER) == trailer_issued_q[27]);
        end
    end
`endif

endmodule
