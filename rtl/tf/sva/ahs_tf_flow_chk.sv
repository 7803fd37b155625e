// ============================================================================
// ahs_tf_flow_chk.sv : credit, order, progress and ownership assertions
// ============================================================================
// The properties of the output proofs, on the whole block. Nets of the
// enumerator, the fit and the output unit are reached from the top.
/* verilator lint_off SYNCASYNCNET */
module ahs_tf_flow_chk #(
    parameter H            = 32,
    parameter OUT_DEPTH    = 64,
    parameter NARROW_DEPTH = 9
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [$clog2(OUT_DEPTH):0] credit,
    input wire                       fire,
    input wire                       fire_header,
    input wire                       fire_trailer,
    input wire [               29:0] header_seq,
    input wire                       e1_valid,
    input wire                       fi_valid,
    input wire [               23:1] fit_stages,
    input wire                       fo_valid,
    input wire                       fit_credit,
    input wire [$clog2(OUT_DEPTH):0] fifo_level,
    input wire                       out_credit,
    input wire                       m_axis_tvalid,
    input wire                       m_axis_tready,
    input wire [               29:0] beat_seq,
    input wire                       beat_header,
    input wire                       beat_trailer,
    input wire                       record_load,
    input wire [                1:0] record_kind,
    input wire [            2*H-1:0] record_inner,
    input wire [                3:0] record_count,
    input wire                       group_push,
    input wire                       group_last,
    input wire                       group_end,
    input wire                       issue_stall,
    input wire [               11:0] slot_states,
    input wire [                3:0] slot_release,
    input wire [                3:0] slot_adjacent,
    input wire [                7:0] slot_prev,
    input wire                       r1_seed,
    input wire                       r1_seed_prev,
    input wire [                3:0] r1_cand_max,
    input wire [            2*H-1:0] r1_inner,
    input wire [            2*H-1:0] r1_outer,
    input wire                       r2_seed,
    input wire [            2*H-1:0] r2_inner,
    input wire [            2*H-1:0] r2_outer,
    input wire [                3:0] r2_count
);

    // A trailer marker meets at most the fit, the FIFO and the output
    // register ahead of it, each clock of ready moving it one place.
    localparam LIMIT = 28 + OUT_DEPTH;

    // ------------------------------------------------------------------------
    // Items between issue and credit return
    // ------------------------------------------------------------------------
    logic   [7:0] in_flight;
    integer       stage;

    always_comb begin
        in_flight = 8'(e1_valid) + 8'(fi_valid) + 8'(fo_valid) + 8'(fit_credit) + 8'(fifo_level)
            + 8'(m_axis_tvalid) + 8'(out_credit);
        for (stage = 1; stage <= 23; stage = stage + 1) begin
            in_flight = in_flight + 8'(fit_stages[stage]);
        end
    end

    // ------------------------------------------------------------------------
    // Step numbers of the headers issued, and trailers in flight
    // ------------------------------------------------------------------------
    logic [29:0] header_queue                               [$];
    logic [31:0] trailer_queue                              [$];
    logic [31:0] ready_clocks;
    logic        order_ok;

    wire         beat_fire = m_axis_tvalid && m_axis_tready;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            header_queue.delete();
            trailer_queue.delete();
            ready_clocks <= '0;
            order_ok     <= 1'b1;
        end else begin
            if (m_axis_tready) begin
                ready_clocks <= ready_clocks + 32'd1;
            end
            if (fire_header) begin
                header_queue.push_back(header_seq);
            end
            if (fire_trailer) begin
                trailer_queue.push_back(ready_clocks);
            end
            if (beat_fire && beat_header) begin
                order_ok <= (header_queue.size() != 0) && (header_queue[0] == beat_seq);
                if (header_queue.size() != 0) begin
                    void'(header_queue.pop_front());
                end
            end else begin
                order_ok <= 1'b1;
            end
            if (beat_fire && beat_trailer && (trailer_queue.size() != 0)) begin
                void'(trailer_queue.pop_front());
            end
        end
    end

    wire trailer_late = (trailer_queue.size() != 0) && (ready_clocks - trailer_queue[0] > LIMIT);

    // ------------------------------------------------------------------------
    // Time of each record in the enumerator, and slots waiting
    // ------------------------------------------------------------------------
    // A record is finished once its last item has left the narrowing and
    // every group of it that was kept has issued. Its bound counts from the
    // later of its take and the end of the record before it, plus every clock
    // in which an item waited for a credit.
    typedef struct {
        int     id;
        longint take;
        longint take_stalls;
        int     inner;
        int     cand_max;
        bit     track;
        bit     narrowed;
        int     groups;
    } record_t;

    record_t       record_queue    [$];
    int            group_queue     [$];
    longint        clock_count;
    longint        stall_count;
    longint        last_end;
    longint        last_end_stalls;
    int            take_id;
    int            narrow_id;
    int            step_cand_max;
    bit            bound_ok;
    logic    [3:0] waiting_prev;
    integer        slot;

    always @(posedge clk or negedge rst_n) begin
        record_t record;
        longint  start;
        longint  start_stalls;
        longint  limit;

        if (!rst_n) begin
            record_queue.delete();
            group_queue.delete();
            clock_count     = 0;
            stall_count     = 0;
            last_end        = 0;
            last_end_stalls = 0;
            take_id         = 0;
            narrow_id       = 0;
            step_cand_max   = 15;
            bound_ok        = 1'b1;
        end else begin
            bound_ok = 1'b1;

            if (record_load) begin
                record.id          = take_id;
                record.take        = clock_count;
                record.take_stalls = stall_count;
                record.inner       = $countones(record_inner);
                record.cand_max    = (record_kind == 2'd1) ? int'(record_count) : step_cand_max;
                record.track       = (record_kind == 2'd0);
                record.narrowed    = 1'b0;
                record.groups      = 0;
                record_queue.push_back(record);
                take_id = take_id + 1;
                if (record_kind == 2'd1) begin
                    step_cand_max = int'(record_count);
                end
            end

            // Groups kept and items leaving the narrowing, in record order
            foreach (record_queue[k]) begin
                if (record_queue[k].id == narrow_id) begin
                    if (group_push) begin
                        record_queue[k].groups++;
                    end
                    if (group_last) begin
                        record_queue[k].narrowed = 1'b1;
                    end
                end
                if (group_end && (group_queue.size() != 0) && (record_queue[k].id == group_queue[0])) begin
                    record_queue[k].groups--;
                end
            end
            if (group_end && (group_queue.size() != 0)) begin
                void'(group_queue.pop_front());
            end
            if (group_push) begin
                group_queue.push_back(narrow_id);
            end
            if (group_last) begin
                narrow_id = narrow_id + 1;
            end

            // The oldest record ends once both are done
            while ((record_queue.size() != 0) && record_queue[0].narrowed && (record_queue[0].groups == 0)) begin
                record = record_queue.pop_front();
                start = (record.take > last_end) ? record.take : last_end;
                start_stalls = (record.take > last_end) ? record.take_stalls : last_end_stalls;
                limit        = record.track ? record.inner + record.cand_max - 1 + NARROW_DEPTH : NARROW_DEPTH;
                bound_ok     = bound_ok && ((clock_count - start) <= limit + (stall_count - start_stalls));
                last_end = clock_count;
                last_end_stalls = stall_count;
            end

            clock_count = clock_count + 1;
            if (issue_stall) begin
                stall_count = stall_count + 1;
            end
        end
    end

    // A loading or complete slice reads the slot before it once its step runs
    always_comb begin
        waiting_prev = '0;
        for (slot = 0; slot < 4; slot = slot + 1) begin
            if (((slot_states[3*slot+:3] == 3'd1) || (slot_states[3*slot+:3] == 3'd2)) && slot_adjacent[slot]) begin
                waiting_prev[slot_prev[2*slot+:2]] = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
    a_credit_balance :
    assert property (@(posedge clk) disable iff (!rst_n) 9'(credit) + 9'(in_flight) == 9'(OUT_DEPTH))
    else $error("credits and items in flight do not add up to OUT_DEPTH");

    a_step_order :
    assert property (@(posedge clk) disable iff (!rst_n) order_ok)
    else $error("packet header out of step order");

    a_trailer_progress :
    assert property (@(posedge clk) disable iff (!rst_n) !trailer_late)
    else $error("trailer marker not sent within its bound of ready clocks");

    // ------------------------------------------------------------------------
    // Exactly-once mask and candidate count of each seed in the scan
    // ------------------------------------------------------------------------
    // A seed of B - 1 drops its inner hits of B - 1 when no outer hit of B
    // matched, and its candidates are the smaller of its pairs and CAND_MAX.
    logic           s1_seed_q;
    logic           s1_prev_q;
    logic [    3:0] s1_cand_max_q;
    logic [2*H-1:0] s1_inner_q;
    logic [2*H-1:0] s1_outer_q;
    logic [2*H-1:0] inner_expected;
    logic [   15:0] seed_pairs;
    logic [    7:0] inner_low;
    logic [    7:0] inner_high;
    logic [    7:0] outer_low;
    logic [    7:0] outer_high;

    always_ff @(posedge clk) begin
        s1_seed_q     <= r1_seed;
        s1_prev_q     <= r1_seed_prev;
        s1_cand_max_q <= r1_cand_max;
        s1_inner_q    <= r1_inner;
        s1_outer_q    <= r1_outer;
    end

    always_comb begin
        inner_low  = '0;
        inner_high = '0;
        outer_low  = '0;
        outer_high = '0;
        for (int i = 0; i < H; i++) begin
            inner_low  = inner_low + 8'(s1_inner_q[i]);
            inner_high = inner_high + 8'(s1_inner_q[H+i]);
            outer_low  = outer_low + 8'(s1_outer_q[i]);
            outer_high = outer_high + 8'(s1_outer_q[H+i]);
        end
        seed_pairs = 16'(inner_high) * 16'(outer_low + outer_high)
            + 16'(inner_low) * 16'(s1_prev_q ? outer_high : outer_low + outer_high);
        inner_expected = (s1_prev_q && (outer_high == '0)) ? (s1_inner_q & {{H{1'b1}}, {H{1'b0}}}) : s1_inner_q;
    end

    a_seed_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
        r2_seed && s1_seed_q |-> r2_inner == inner_expected && r2_outer == s1_outer_q)
    else $error("seed record vectors differ from the exactly-once rule");

    a_candidate_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        r2_seed && s1_seed_q |-> 16'(r2_count) == ((seed_pairs > 16'(s1_cand_max_q)) ? 16'(s1_cand_max_q) : seed_pairs))
    else $error("seed candidates differ from the smaller of its pairs and CAND_MAX");

    a_record_bound :
    assert property (@(posedge clk) disable iff (!rst_n) bound_ok)
    else
        $error(
            "record not finished within matching inner hits, CAND_MAX - 1 and the narrowing depth"
        );

    a_waiting_prev_kept :
    assert property (@(posedge clk) disable iff (!rst_n) (slot_release & waiting_prev) == 4'd0)
    else $error("slot freed while an adjacent slice that follows it waits");

endmodule

bind ahs_tf_top ahs_tf_flow_chk #(
    .H           (H),
    .OUT_DEPTH   (OUT_DEPTH),
    .NARROW_DEPTH(AHS_TF_NARROW_DEPTH)
) u_flow_chk (
    .clk(clk),
    .rst_n(u_pair_enum.rst_n),
    .credit(u_pair_enum.credit_q),
    .fire(u_pair_enum.fire),
    .fire_header(u_pair_enum.fire_header),
    .fire_trailer(u_pair_enum.sd_valid),
    .header_seq(u_pair_enum.rec_seq),
    .e1_valid(u_pair_enum.e1_valid_q),
    .fi_valid(u_pair_enum.fi_valid),
    .fit_stages(u_fit.stage_valid),
    .fo_valid(u_fit.fo_valid),
    .fit_credit(u_fit.fit_credit),
    .fifo_level(u_track_out.fifo_level),
    .out_credit(u_track_out.out_credit),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .beat_seq(m_axis_tdata[125:96]),
    .beat_header(m_axis_tuser == 2'd1),
    .beat_trailer(m_axis_tuser == 2'd2),
    .record_load(u_pair_enum.u_narrow.load),
    .record_kind(u_pair_enum.sr_kind),
    .record_inner(u_pair_enum.sr_inner),
    .record_count(u_pair_enum.sr_count),
    .group_push(u_pair_enum.u_narrow.push),
    .group_last(u_pair_enum.u_narrow.out_valid && u_pair_enum.u_narrow.out_last),
    .group_end(u_pair_enum.fire && u_pair_enum.last_item),
    .issue_stall(u_pair_enum.cur_valid_q && (u_pair_enum.credit_q == '0)),
    .slot_states({
        u_hit_store.state_q[3],
        u_hit_store.state_q[2],
        u_hit_store.state_q[1],
        u_hit_store.state_q[0]
    }),
    .slot_release(u_hit_store.slot_release),
    .slot_adjacent(u_hit_store.adjacent_q),
    .slot_prev({
        u_hit_store.prev_slot_q[3],
        u_hit_store.prev_slot_q[2],
        u_hit_store.prev_slot_q[1],
        u_hit_store.prev_slot_q[0]
    }),
    .r1_seed(u_seed_scan.r1_valid_q && (u_seed_scan.r1_kind_q == 2'd0)),
    .r1_seed_prev(u_seed_scan.r1_seed_prev_q),
    .r1_cand_max(u_seed_scan.r1_cand_max_q),
    .r1_inner(u_seed_scan.r1_inner_q),
    .r1_outer(u_seed_scan.r1_outer_q),
    .r2_seed(u_seed_scan.r2_valid_q && (u_seed_scan.r2_kind_q == 2'd0)),
    .r2_inner(u_seed_scan.r2_inner_q),
    .r2_outer(u_seed_scan.r2_outer_q),
    .r2_count(u_seed_scan.r2_count_q)
);
