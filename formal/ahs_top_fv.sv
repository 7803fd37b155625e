// ============================================================================
// ahs_top_fv.sv : sort domain accounting and slice order proof
// ============================================================================
module ahs_top_fv #(
    parameter LINKS   = 2,
    parameter BANKS   = 2,
    parameter BUCKETS = 8,
    parameter SLOTS   = 4
) (
    input wire                sort_clk,
    input wire                sort_rst_n,
    input wire                sort_rst_sync_n,
    input wire                sort_xing_hold,
    input wire                sort_xing_clear,
    input wire                sort_sees_link_reset,
    input wire [        31:0] sort_tick,
    input wire                sort_tick_valid,
    input wire                sort_tick_jump,
    input wire [         9:0] cfg_lateness,
    input wire [         6:0] cfg_quota,
    input wire [        29:0] close_seq,
    input wire [        29:0] read_seq,
    input wire [   LINKS-1:0] ext_valid,
    input wire [LINKS*30-1:0] ext_seq,
    input wire [LINKS*27-1:0] ext_entry,
    input wire [   LINKS-1:0] ext_ready,
    input wire [   LINKS-1:0] mk_valid,
    input wire [ LINKS*2-1:0] mk_cmd,
    input wire [LINKS*32-1:0] mk_offset,
    input wire                mk_release,
    input wire [   LINKS-1:0] ev_late_rtr,
    input wire [   LINKS-1:0] ev_quota,
    input wire [   LINKS-1:0] ev_overflow,
    input wire [   BANKS-1:0] st_close_valid,
    input wire [BANKS*30-1:0] st_close_seq,
    input wire                rd_cmd_valid,
    input wire [        29:0] rd_cmd_seq,
    input wire                seq_running,
    input wire                seq_flushing,
    input wire                seq_barrier_busy,
    input wire                desc_valid,
    input wire                desc_ready,
    input wire [        29:0] desc_seq,
    input wire [        29:0] desc_bucket,
    input wire [         7:0] desc_epoch,
    input wire [   BANKS-1:0] lane_valid,
    input wire [BANKS*27-1:0] lane_entry,
    input wire [   BANKS-1:0] lane_ready
);

    // verilog_format: off
    localparam       INDEX_W    = $clog2(BUCKETS);
    localparam       COUNT_W    = 8;
    localparam       QUIET      = 8;
    localparam [1:0] CMD_START  = 2'd1;
    localparam [1:0] CMD_DRAIN  = 2'd3;
    // verilog_format: on

    integer link;
    integer bank;

    // ========================================================================
    // Environment of the cut units
    // ========================================================================
    // The crossings, the time synchronizer, the filters, the extenders, the
    // register block and the slice packer are cut points, so their outputs
    // are free inputs constrained below. Hits leave when the packer takes
    // them from a lane, and slices when it takes their descriptor.
    reg started_q = 1'b0;
    reg primed_q = 1'b0;

    always @(posedge sort_clk) begin
        started_q <= 1'b1;
        primed_q  <= started_q;
    end

    // Sort reset at start only, link domain never in reset. The reset
    // synchronizer is cut, and the sort domain leaves reset after the first
    // cycle rather than three cycles after the pin.
    always @(*) begin
        if (!primed_q) begin
            assume (!sort_rst_n);
        end else begin
            assume (sort_rst_n);
        end
        if (!started_q) begin
            assume (!sort_rst_sync_n);
        end else begin
            assume (sort_rst_sync_n);
        end
        assume (!sort_xing_hold);
        assume (!sort_xing_clear);
        assume (!sort_sees_link_reset);
    end

    // Time base valid, stepping by at most one tick a cycle
    reg [31:0] tick_q;

    always @(posedge sort_clk) begin
        tick_q <= sort_tick;
    end

    always @(*) begin
        assume (sort_tick_valid);
        assume (!sort_tick_jump);
        if (started_q) begin
            assume ((sort_tick == tick_q) || (sort_tick == tick_q + 32'd1));
        end
    end

    // Registers at fixed legal values
    reg [6:0] quota_q;

    always @(posedge sort_clk) begin
        quota_q <= cfg_quota;
    end

    always @(*) begin
        assume (cfg_lateness == 10'd0);
        assume (cfg_quota >= 7'd1 && cfg_quota <= SLOTS);
        if (started_q) begin
            assume (cfg_quota == quota_q);
        end
    end

    // Run markers: held until released, the same command and offset on
    // every link, and commands legal for the run state
    reg [   LINKS-1:0] mk_hold_q;
    reg [ 2*LINKS-1:0] mk_cmd_q;
    reg [32*LINKS-1:0] mk_offset_q;
    reg                run_q;
    reg                draining_q;

    always @(posedge sort_clk) begin
        if (!sort_rst_sync_n) begin
            mk_hold_q  <= {LINKS{1'b0}};
            run_q      <= 1'b0;
            draining_q <= 1'b0;
        end else begin
            mk_hold_q <= mk_valid & ~{LINKS{mk_release}};
            if (mk_release && mk_valid[0] && mk_cmd[1:0] == CMD_START) begin
                run_q      <= 1'b1;
                draining_q <= 1'b0;
            end
            if (mk_valid[0] && mk_cmd[1:0] == CMD_DRAIN) begin
                draining_q <= 1'b1;
            end
            if (mk_release && mk_valid[0] && mk_cmd[1:0] == CMD_DRAIN) begin
                run_q <= 1'b0;
            end
        end
        mk_cmd_q    <= mk_cmd;
        mk_offset_q <= mk_offset;
    end

    always @(*) begin
        for (link = 0; link < LINKS; link = link + 1) begin
            if (!sort_rst_sync_n) begin
                assume (!mk_valid[link]);
                assume (!ext_valid[link]);
            end
            if (mk_hold_q[link]) begin
                assume (mk_valid[link]);
                assume (mk_cmd[link*2+:2] == mk_cmd_q[link*2+:2]);
                assume (mk_offset[link*32+:32] == mk_offset_q[link*32+:32]);
            end
            if (mk_valid[link]) begin
                assume (mk_cmd[link*2+:2] != 2'd0);
                assume (mk_cmd[link*2+:2] == mk_cmd[1:0]);
                assume (mk_offset[link*32+:32] == mk_offset[31:0]);
                assume (!(mk_cmd[link*2+:2] == CMD_START && run_q));
                assume (!(mk_cmd[link*2+:2] == CMD_DRAIN && !run_q));
            end
        end
    end

    // Hits flow between RUN_START and DRAIN, a chain stops at its marker,
    // and the extender has already dropped early hits
    wire [29:0] ext_lead[0:LINKS-1];

    genvar lane;
    generate
        for (lane = 0; lane < LINKS; lane = lane + 1) begin : g_lead
            assign ext_lead[lane] = ext_seq[lane*30+:30] - read_seq;
        end
    endgenerate

    always @(*) begin
        for (link = 0; link < LINKS; link = link + 1) begin
            if (ext_valid[link]) begin
                assume (run_q && !draining_q);
                assume (!mk_valid[link]);
                assume ((ext_lead[link] < BUCKETS) || (ext_lead[link] > 30'h3FFF_FF00));
            end
        end
    end

    // ========================================================================
    // Accounting
    // ========================================================================
    reg  [COUNT_W-1:0] accepted_q;
    reg  [COUNT_W-1:0] dropped_q;
    reg  [COUNT_W-1:0] output_q;
    reg  [        4:0] quiet_q;
    reg  [COUNT_W-1:0] accepted_now;
    reg  [COUNT_W-1:0] dropped_now;
    reg  [COUNT_W-1:0] output_now;
    wire [  BANKS-1:0] lane_pop = lane_valid & lane_ready;
    wire               desc_take = desc_valid && desc_ready;
    wire               idle_point;

    always @(*) begin
        accepted_now = {COUNT_W{1'b0}};
        dropped_now  = {COUNT_W{1'b0}};
        output_now   = {COUNT_W{1'b0}};
        for (link = 0; link < LINKS; link = link + 1) begin
            accepted_now = accepted_now + (ext_valid[link] && ext_ready[link]);
            dropped_now  = dropped_now + ev_late_rtr[link] + ev_quota[link] + ev_overflow[link];
        end
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
            output_now = output_now + lane_pop[bank];
        end
    end

    always @(posedge sort_clk) begin
        if (!sort_rst_sync_n) begin
            accepted_q <= {COUNT_W{1'b0}};
            dropped_q  <= {COUNT_W{1'b0}};
            output_q   <= {COUNT_W{1'b0}};
            quiet_q    <= 5'd0;
        end else begin
            accepted_q <= accepted_q + accepted_now;
            dropped_q  <= dropped_q + dropped_now;
            output_q   <= output_q + output_now;
            if ((|(ext_valid & ext_ready)) || (|lane_valid) || desc_valid || seq_running || seq_barrier_busy || seq_flushing) begin
                quiet_q <= 5'd0;
            end else if (quiet_q != 5'h1F) begin
                quiet_q <= quiet_q + 5'd1;
            end
        end
    end

    // Idle and flushed: the sequencer has been idle, with no hit taken and
    // nothing offered to the packer, for QUIET cycles
    assign idle_point = sort_rst_sync_n && (quiet_q >= QUIET);

    always @(*) begin
        if (idle_point) begin
            assert (accepted_q == output_q + dropped_q);
        end
    end

    // ========================================================================
    // No read before close
    // ========================================================================
    reg  [BUCKETS-1:0] closed_q                             [0:BANKS-1];
    wire [INDEX_W-1:0] read_index = rd_cmd_seq[INDEX_W-1:0];
    wire [       29:0] read_lead = rd_cmd_seq - close_seq;

    always @(posedge sort_clk) begin
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
            if (!sort_rst_sync_n) begin
                closed_q[bank] <= {BUCKETS{1'b0}};
            end else begin
                if (st_close_valid[bank]) begin
                    closed_q[bank][st_close_seq[bank*30+:INDEX_W]] <= 1'b1;
                end
                if (rd_cmd_valid) begin
                    closed_q[bank][read_index] <= 1'b0;
                end
            end
        end
    end

    always @(*) begin
        if (sort_rst_sync_n && rd_cmd_valid) begin
            assert (read_lead[29]);
            for (bank = 0; bank < BANKS; bank = bank + 1) begin
                assert (closed_q[bank][read_index]);
            end
        end
    end

    // ========================================================================
    // Slice order
    // ========================================================================
    reg         header_seen_q;
    reg  [29:0] last_seq_q;
    reg  [29:0] last_bucket_q;
    reg  [ 7:0] last_epoch_q;
    wire        header = desc_take;
    wire [29:0] header_seq = desc_seq;
    wire [29:0] header_bucket = desc_bucket;
    wire [ 7:0] header_epoch = desc_epoch;
    wire [29:0] seq_step = header_seq - last_seq_q;
    wire [29:0] bucket_step = header_bucket - last_bucket_q;
    wire [ 7:0] epoch_step = header_epoch - last_epoch_q;

    always @(posedge sort_clk) begin
        if (!sort_rst_sync_n) begin
            header_seen_q <= 1'b0;
        end else if (header) begin
            header_seen_q <= 1'b1;
            last_seq_q    <= header_seq;
            last_bucket_q <= header_bucket;
            last_epoch_q  <= header_epoch;
        end
    end

    always @(*) begin
        if (header && header_seen_q) begin
            assert (!seq_step[29] && seq_step != 30'd0);
            if (epoch_step == 8'd0) begin
                assert (!bucket_step[29] && bucket_step != 30'd0);
            end else begin
                assert (!epoch_step[7]);
            end
        end
    end

    // ========================================================================
    // One tracked hit
    // ========================================================================
    // The tracked entry is any value that enters at most once. Its drops
    // are taken where the router and the store decide them.
    // A register that keeps its value and has no reset starts from any
    // value, which makes it a free constant for the proof.
    reg [26:0] track_entry;

    always @(posedge sort_clk) begin
        track_entry <= track_entry;
    end

    reg [1:0] track_in_q;
    reg [1:0] track_out_q;
    reg [1:0] track_drop_q;
    reg [1:0] track_in_now;
    reg [1:0] track_out_now;
    reg [1:0] track_drop_now;

    always @(*) begin
        track_in_now   = 2'd0;
        track_out_now  = 2'd0;
        track_drop_now = 2'd0;
        for (link = 0; link < LINKS; link = link + 1) begin
            if (ext_valid[link] && ext_ready[link] && ext_entry[link*27+:27] == track_entry) begin
                track_in_now = track_in_now + 2'd1;
            end
        end
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
            if (lane_pop[bank] && lane_entry[bank*27+:27] == track_entry) begin
                track_out_now = track_out_now + 2'd1;
            end
        end
        if (ahs_top.g_bank[0].u_router.hit_late || ahs_top.g_bank[0].u_router.hit_quota) begin
            if (ahs_top.g_bank[0].u_router.s2_entry_q == track_entry) begin
                track_drop_now = track_drop_now + 2'd1;
            end
        end
        if (ahs_top.g_bank[1].u_router.hit_late || ahs_top.g_bank[1].u_router.hit_quota) begin
            if (ahs_top.g_bank[1].u_router.s2_entry_q == track_entry) begin
                track_drop_now = track_drop_now + 2'd1;
            end
        end
        if (ahs_top.g_bank[0].u_store.op_overflow && ahs_top.g_bank[0].u_store.op_entry_q == track_entry) begin
            track_drop_now = track_drop_now + 2'd1;
        end
        if (ahs_top.g_bank[1].u_store.op_overflow && ahs_top.g_bank[1].u_store.op_entry_q == track_entry) begin
            track_drop_now = track_drop_now + 2'd1;
        end
    end

    always @(posedge sort_clk) begin
        if (!sort_rst_sync_n) begin
            track_in_q   <= 2'd0;
            track_out_q  <= 2'd0;
            track_drop_q <= 2'd0;
        end else begin
            track_in_q   <= track_in_q + track_in_now;
            track_out_q  <= track_out_q + track_out_now;
            track_drop_q <= track_drop_q + track_drop_now;
        end
    end

    always @(*) begin
        assume (track_in_q + track_in_now <= 2'd1);
        if (sort_rst_sync_n) begin
            assert (track_out_q + track_drop_q <= track_in_q);
            if (idle_point) begin
                assert (track_out_q + track_drop_q == track_in_q);
            end
        end
    end


`ifdef REACH
    // The witness search is narrowed to one link, time moving every cycle
    // and the packer always ready. A trace found so is a trace of the
    // environment above.
    always @(*) begin
        if (started_q) begin
            assume (sort_tick == tick_q + 32'd1);
        end
        assume (&lane_ready);
        assume (desc_ready);
        assume (!ext_valid[1]);
    end

    // Steps of a slice that the bounded depth must reach, up to the tracked
    // hit taken by the packer
    always @(*) begin
        if (sort_rst_sync_n) begin
            cover (rd_cmd_valid);
            cover (desc_take);
            cover (track_out_now != 2'd0);
        end
    end
`endif

endmodule

bind ahs_top ahs_top_fv #(
    .LINKS  (LINKS),
    .BANKS  (BANKS),
    .BUCKETS(BUCKETS),
    .SLOTS  (SLOTS)
) u_top_fv (
    .sort_clk            (sort_clk),
    .sort_rst_n          (sort_rst_n),
    .sort_rst_sync_n     (sort_rst_sync_n),
    .sort_xing_hold      (sort_xing_hold),
    .sort_xing_clear     (sort_xing_clear),
    .sort_sees_link_reset(sort_sees_link_reset),
    .sort_tick           (sort_tick),
    .sort_tick_valid     (sort_tick_valid),
    .sort_tick_jump      (sort_tick_jump),
    .cfg_lateness        (cfg_lateness),
    .cfg_quota           (cfg_quota),
    .close_seq           (close_seq),
    .read_seq            (read_seq),
    .ext_valid           (ext_valid),
    .ext_seq             (ext_seq),
    .ext_entry           (ext_entry),
    .ext_ready           (ext_ready),
    .mk_valid            (mk_valid),
    .mk_cmd              (mk_cmd),
    .mk_offset           (mk_offset),
    .mk_release          (mk_release),
    .ev_late_rtr         (ev_late_rtr),
    .ev_quota            (ev_quota),
    .ev_overflow         (ev_overflow),

    .st_close_valid  (st_close_valid),
    .st_close_seq    (st_close_seq),
    .rd_cmd_valid    (rd_cmd_valid),
    .rd_cmd_seq      (rd_cmd_seq),
    .seq_running     (seq_running),
    .seq_flushing    (seq_flushing),
    .seq_barrier_busy(seq_barrier_busy),

    .desc_valid (desc_valid),
    .desc_ready (desc_ready),
    .desc_seq   (desc_seq),
    .desc_bucket(desc_bucket),
    .desc_epoch (desc_epoch),
    .lane_valid (lane_valid),
    .lane_entry (lane_entry),
    .lane_ready (lane_ready)
);
