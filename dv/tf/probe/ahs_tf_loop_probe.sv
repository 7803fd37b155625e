// ============================================================================
// ahs_tf_loop_probe.sv : clocks per step in the slot loop
// ============================================================================
module ahs_tf_loop_probe #(
    parameter H = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_take_trailer,
    input logic                 m_take_trailer,
    input logic                 header_waits,
    input logic                 header_slot_ready,
    input logic                 header_start_open,
    input logic                 rx_do_start,
    input logic                 rx_do_commit,
    input logic                 store_start,
    input logic [          1:0] store_alloc_slot,
    input logic                 store_commit,
    input logic                 store_discard,
    input logic [          1:0] store_load_slot,
    input logic [          3:0] store_release,
    input logic                 scan_take,
    input logic [          1:0] scan_take_slot,
    input logic                 scan_trailer,
    input logic                 enum_header,
    input logic                 enum_trailer,
    input logic [          1:0] enum_trailer_slot,
    // step work for the replay dump
    input logic                 s_offer_header,
    input logic                 s_take_header,
    input logic [         15:0] s_header_hits,
    input logic                 m_stalled,
    input logic [          1:0] scan_take_prev_slot,
    input logic                 scan_take_adjacent,
    input logic [  $clog2(H):0] scan_take_seeds_prev,
    input logic [  $clog2(H):0] scan_take_seeds_cur,
    input logic                 scan_room,
    input logic                 scan_busy,
    input logic                 record_valid,
    input logic [          1:0] record_kind,
    input logic                 record_seed_prev,
    input logic [$clog2(H)-1:0] record_seed_index,
    input logic [          3:0] record_count,
    input logic [      2*H-1:0] record_inner,
    input logic [      2*H-1:0] record_outer,
    input logic [      2*H-1:0] record_first_outer,
    input logic                 narrow_pick,
    input logic                 narrow_pick_trailer,
    input logic                 enum_waiting,
    input logic                 enum_no_credit,
    input logic [          7:0] enum_credit,
    input logic [   4*H*16-1:0] win_in_phi,
    input logic [   4*H*16-1:0] win_in_z,
    input logic [    4*H*2-1:0] win_in_tick,
    input logic [      4*H-1:0] win_in_valid,
    input logic [   4*H*16-1:0] win_mid_phi,
    input logic [   4*H*16-1:0] win_mid_z,
    input logic [    4*H*2-1:0] win_mid_tick,
    input logic [      4*H-1:0] win_mid_valid,
    input logic [   4*H*16-1:0] win_out_phi,
    input logic [   4*H*16-1:0] win_out_z,
    input logic [    4*H*2-1:0] win_out_tick,
    input logic [      4*H-1:0] win_out_valid
);

    // ------------------------------------------------------------------------
    // Parts of the loop
    // ------------------------------------------------------------------------
    typedef enum int {
        SPACING,
        SLOT_WAIT,
        START_STORE,
        LOAD,
        COMMIT_TAKE,
        SCAN,
        ENUMERATION,
        TRAILER_RELEASE,
        NARROWING,
        ACCEPT_COMMIT,
        RX_STORE,
        TRAILER_OUT,
        LATENCY,
        PARTS
    } part_e;

    string names[PARTS] = '{
        "header start spacing",
        "header wait for a slot",
        "start to store",
        "load (store start to commit)",
        "commit to take",
        "scan records (take to trailer record)",
        "enumeration (header to trailer marker)",
        "trailer to release",
        "narrowing (inner hits picked per step)",
        "latency: trailer in to receiver commit",
        "latency: receiver commit to store commit",
        "latency: trailer marker to packet trailer out",
        "latency: trailer in to packet trailer out"
    };

    longint sum[PARTS];
    longint count[PARTS];
    longint worst[PARTS];

    function automatic void add(part_e part, longint clocks);
        sum[part] += clocks;
        count[part]++;
        if (clocks > worst[part]) worst[part] = clocks;
    endfunction

    // ------------------------------------------------------------------------
    // Event times
    // ------------------------------------------------------------------------
    longint cycle;
    longint trailer_in       [$];
    longint rx_commit_time   [$];
    longint rx_start_time    [$];
    longint enum_header_time [$];
    longint marker_time      [$];
    longint enum_trailer_time[$];
    longint store_start_time [4];
    longint store_commit_time[4];
    longint take_time        [4];
    longint trailer_time     [4];
    bit     trailer_seen     [4];
    longint accept_pending;
    longint narrow_picks;

    initial begin
        cycle = 0;
        for (int p = 0; p < PARTS; p++) begin
            sum[p]   = 0;
            count[p] = 0;
            worst[p] = 0;
        end
        for (int s = 0; s < 4; s++) trailer_seen[s] = 0;
        narrow_picks = 0;
    end

    always @(posedge clk) begin
        cycle++;
        if (!rst_n) begin
            trailer_in.delete();
            rx_commit_time.delete();
            rx_start_time.delete();
            enum_header_time.delete();
            enum_trailer_time.delete();
            marker_time.delete();
            for (int s = 0; s < 4; s++) trailer_seen[s] = 0;
        end else begin
            // input and receiver
            if (header_waits && header_slot_ready && !header_start_open) add(SPACING, 1);
            if (header_waits && !header_slot_ready) add(SLOT_WAIT, 1);
            if (s_take_trailer) trailer_in.push_back(cycle);
            if (rx_do_start) rx_start_time.push_back(cycle);
            if (rx_do_commit && trailer_in.size() > 0) begin
                longint entered;
                entered = trailer_in.pop_front();
                add(ACCEPT_COMMIT, cycle - entered);
                rx_commit_time.push_back(entered);
                rx_commit_time.push_back(cycle);
            end

            // store
            if (store_start && rx_start_time.size() > 0) begin
                add(START_STORE, cycle - rx_start_time.pop_front());
                store_start_time[store_alloc_slot] = cycle;
            end
            if (store_commit) begin
                add(LOAD, cycle - store_start_time[store_load_slot]);
                store_commit_time[store_load_slot] = cycle;
                if (rx_commit_time.size() >= 2) begin
                    longint entered;
                    longint committed;
                    entered   = rx_commit_time.pop_front();
                    committed = rx_commit_time.pop_front();
                    add(RX_STORE, cycle - committed);
                    marker_time.push_back(entered);
                end
            end

            // scan and enumerator
            if (scan_take) begin
                add(COMMIT_TAKE, cycle - store_commit_time[scan_take_slot]);
                take_time[scan_take_slot] = cycle;
            end
            if (scan_trailer) begin
                // the take of the step is the oldest take without a trailer
                longint oldest;
                int     slot;
                oldest = -1;
                slot   = -1;
                for (int s = 0; s < 4; s++) begin
                    if (take_time[s] >= 0 && (oldest < 0 || take_time[s] < oldest)) begin
                        oldest = take_time[s];
                        slot   = s;
                    end
                end
                if (slot >= 0) begin
                    add(SCAN, cycle - oldest + 1);
                    take_time[slot] = -1;
                end
            end
            if (narrow_pick) narrow_picks++;
            if (narrow_pick_trailer) begin
                add(NARROWING, narrow_picks);
                narrow_picks = 0;
            end
            if (enum_header) enum_header_time.push_back(cycle);
            if (enum_trailer) begin
                if (enum_header_time.size() > 0)
                    add(ENUMERATION, cycle - enum_header_time.pop_front() + 1);
                enum_trailer_time.push_back(cycle);
                trailer_time[enum_trailer_slot] = cycle;
                trailer_seen[enum_trailer_slot] = 1;
            end
            for (int s = 0; s < 4; s++) begin
                if (store_release[s] && trailer_seen[s]) begin
                    add(TRAILER_RELEASE, cycle - trailer_time[s]);
                    trailer_seen[s] = 0;
                end
            end

            // output
            if (m_take_trailer && enum_trailer_time.size() > 0) begin
                add(TRAILER_OUT, cycle - enum_trailer_time.pop_front());
            end
            if (m_take_trailer && marker_time.size() > 0) begin
                add(LATENCY, cycle - marker_time.pop_front());
            end
        end
    end

    // Takes start unset; the store never takes a step in the first clock
    initial begin
        for (int s = 0; s < 4; s++) take_time[s] = -1;
    end

    // ------------------------------------------------------------------------
    // Step dump for the slot loop replay
    // ------------------------------------------------------------------------
    // +LOOP_DUMP=file writes one line per event, with the clock count first:
    //   O c              header beat first offered at the input
    //   S c hits         header beat taken, with the slice's hit count
    //   T c              trailer beat taken
    //   C c slot         store commit, followed by the slot's entries as
    //   E layer index phi z tick   (layer 0 inner, 1 middle, 2 outer)
    //   K c slot prev adjacent seeds_prev seeds_cur   scan take
    //   R c kind seed_prev index count inner outer first_outer
    //                    seed record leaving scan stage 2, vectors in hex
    //   M c slot         trailer marker issued
    //   P c              packet trailer beat taken at the output
    //   X ...            stall counts of the whole run
    int     dump_fd;
    longint dump_cycle;
    bit     offer_open;
    longint credit_stalls;
    longint output_stalls;
    longint room_stalls;
    int     credit_min;

    initial begin
        string path;
        dump_fd       = 0;
        dump_cycle    = 0;
        offer_open    = 0;
        credit_stalls = 0;
        output_stalls = 0;
        room_stalls   = 0;
        credit_min    = 255;
        if ($value$plusargs("LOOP_DUMP=%s", path)) begin
            dump_fd = $fopen(path, "w");
            if (dump_fd == 0) $error("loop probe: cannot open %s", path);
        end
    end

    function automatic void dump_entries(input int slot);
        for (int e = 0; e < H; e++) begin
            int                 at;
            logic signed [15:0] z;
            at = slot * H + e;
            z  = win_in_z[16*at+:16];
            if (win_in_valid[at])
                $fdisplay(
                    dump_fd,
                    "E 0 %0d %0d %0d %0d",
                    e,
                    win_in_phi[16*at+:16],
                    z,
                    win_in_tick[2*at+:2]
                );
            z = win_mid_z[16*at+:16];
            if (win_mid_valid[at])
                $fdisplay(
                    dump_fd,
                    "E 1 %0d %0d %0d %0d",
                    e,
                    win_mid_phi[16*at+:16],
                    z,
                    win_mid_tick[2*at+:2]
                );
            z = win_out_z[16*at+:16];
            if (win_out_valid[at])
                $fdisplay(
                    dump_fd,
                    "E 2 %0d %0d %0d %0d",
                    e,
                    win_out_phi[16*at+:16],
                    z,
                    win_out_tick[2*at+:2]
                );
        end
    endfunction

    always @(posedge clk) begin
        dump_cycle++;
        if (dump_fd != 0 && rst_n) begin
            // input
            if (s_offer_header && !offer_open) $fdisplay(dump_fd, "O %0d", dump_cycle);
            offer_open = s_offer_header && !s_take_header;
            if (s_take_header) $fdisplay(dump_fd, "S %0d %0d", dump_cycle, s_header_hits);
            if (s_take_trailer) $fdisplay(dump_fd, "T %0d", dump_cycle);

            // store and scan
            if (store_commit) begin
                $fdisplay(dump_fd, "C %0d %0d", dump_cycle, store_load_slot);
                dump_entries(store_load_slot);
            end
            if (scan_take)
                $fdisplay(
                    dump_fd,
                    "K %0d %0d %0d %0d %0d %0d",
                    dump_cycle,
                    scan_take_slot,
                    scan_take_prev_slot,
                    scan_take_adjacent,
                    scan_take_seeds_prev,
                    scan_take_seeds_cur
                );
            if (record_valid)
                $fdisplay(
                    dump_fd,
                    "R %0d %0d %0d %0d %0d %h %h %h",
                    dump_cycle,
                    record_kind,
                    record_seed_prev,
                    record_seed_index,
                    record_count,
                    record_inner,
                    record_outer,
                    record_first_outer
                );

            // enumerator and output
            if (enum_trailer) $fdisplay(dump_fd, "M %0d %0d", dump_cycle, enum_trailer_slot);
            if (m_take_trailer) $fdisplay(dump_fd, "P %0d", dump_cycle);
            if (enum_waiting && enum_no_credit) credit_stalls++;
            if (enum_credit < credit_min) credit_min = enum_credit;
            if (m_stalled) output_stalls++;
            if (scan_busy && !scan_room) room_stalls++;
        end
    end

    final begin
        if (dump_fd != 0) begin
            $fdisplay(dump_fd,
                      "X credit_stalls %0d credit_min %0d output_stalls %0d room_stalls %0d",
                      credit_stalls, credit_min, output_stalls, room_stalls);
            $fclose(dump_fd);
        end
    end

    // ------------------------------------------------------------------------
    // Report
    // ------------------------------------------------------------------------
    final begin
        longint steps;
        if ($test$plusargs("LOOP_STATS")) begin
            steps = count[LOAD];
            $display("loop: %0d steps", steps);
            for (int p = 0; p < PARTS; p++) begin
                if (p == SPACING || p == SLOT_WAIT) begin
                    $display("loop: %-46s mean %7.2f clocks per step, %0d clocks in all", names[p],
                             (steps > 0) ? real'(sum[p]) / real'(steps) : 0.0, sum[p]);
                end else begin
                    $display("loop: %-46s mean %7.2f clocks, worst %0d, over %0d", names[p],
                             (count[p] > 0) ? real'(sum[p]) / real'(count[p]) : 0.0, worst[p],
                             count[p]);
                end
            end
        end
    end

endmodule

// The probe reads nets inside the units, which a netlist does not keep
`ifndef AHS_GATES
bind ahs_tf_top ahs_tf_loop_probe #(
    .H(H)
) u_loop_probe (
    .clk(clk),
    .rst_n(rst_sync_n),
    .s_take_trailer(s_axis_tvalid && s_axis_tready && s_axis_tuser == 2'd2),
    .m_take_trailer(m_axis_tvalid && m_axis_tready && m_axis_tuser == 2'd2),
    .header_waits     (u_slice_rx.head_valid && u_slice_rx.state_between && u_slice_rx.head_is_header
                       && !u_slice_rx.beat_fails),
    .header_slot_ready(st_slots_free != 3'd0),
    .header_start_open(u_slice_rx.start_open),
    .rx_do_start(u_slice_rx.do_start),
    .rx_do_commit(u_slice_rx.do_commit),
    .store_start(gs_start),
    .store_alloc_slot(u_hit_store.alloc_slot),
    .store_commit(gs_commit && u_hit_store.loading),
    .store_discard(gs_discard),
    .store_load_slot(u_hit_store.load_slot_q),
    .store_release(4'(u_hit_store.slot_release)),
    .scan_take(sq_take),
    .scan_take_slot(sq_slot),
    .scan_trailer(u_seed_scan.room && u_seed_scan.state_q == 2'd3),
    .enum_header(u_pair_enum.fire && u_pair_enum.cur_kind_q == 2'd1),
    .enum_trailer(sd_valid),
    .enum_trailer_slot(sd_slot),
    .s_offer_header(s_axis_tvalid && s_axis_tuser == 2'd1),
    .s_take_header(s_axis_tvalid && s_axis_tready && s_axis_tuser == 2'd1),
    .s_header_hits(s_axis_tdata[15:0]),
    .m_stalled(m_axis_tvalid && !m_axis_tready),
    .scan_take_prev_slot(sq_prev_slot),
    .scan_take_adjacent(sq_adjacent),
    .scan_take_seeds_prev(sq_seeds_prev),
    .scan_take_seeds_cur(sq_seeds_cur),
    .scan_room(u_seed_scan.room),
    .scan_busy(u_seed_scan.state_q != 2'd0 || sq_valid),
    .record_valid(u_seed_scan.r2_valid_q),
    .record_kind(u_seed_scan.r2_kind_q),
    .record_seed_prev(u_seed_scan.r2_seed_prev_q),
    .record_seed_index(u_seed_scan.r2_seed_index_q),
    .record_count(u_seed_scan.r2_count_q),
    .record_inner(u_seed_scan.r2_inner_q),
    .record_outer(u_seed_scan.r2_outer_q),
    .record_first_outer(u_seed_scan.r2_first_outer_q),
    .narrow_pick(u_pair_enum.u_narrow.pick_track),
    .narrow_pick_trailer(u_pair_enum.u_narrow.pick && u_pair_enum.u_narrow.rec_kind_q == 2'd2),
    .enum_waiting(u_pair_enum.cur_valid_q),
    .enum_no_credit(u_pair_enum.credit_q == 0),
    .enum_credit(8'(u_pair_enum.credit_q)),
    .win_in_phi(win_in_phi),
    .win_in_z(win_in_z),
    .win_in_tick(win_in_tick),
    .win_in_valid(win_in_valid),
    .win_mid_phi(win_mid_phi),
    .win_mid_z(win_mid_z),
    .win_mid_tick(win_mid_tick),
    .win_mid_valid(win_mid_valid),
    .win_out_phi(win_out_phi),
    .win_out_z(win_out_z),
    .win_out_tick(win_out_tick),
    .win_out_valid(win_out_valid)
);
`endif
