// ============================================================================
// ahs_cdb_eoc_read.v : EoC round-robin read and hit classification
// ============================================================================
module ahs_cdb_eoc_read #(
    parameter PAIRS = 128
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // EoC read port
    input  wire [                            PAIRS-1:0] eoc_pending,
    output wire                                         eoc_read,
    output wire [((PAIRS > 1) ? $clog2(PAIRS) : 1)-1:0] eoc_addr,
    input  wire                                         eoc_rvalid,
    input  wire [                                 31:0] eoc_rhit,
    input  wire                                         eoc_repoch,
    // settings
    input  wire                                         cfg_enable,
    input  wire [                            PAIRS-1:0] cfg_pair_enable,
    input  wire [                                 10:0] cfg_age_limit,
    // time
    input  wire [                                 10:0] tick,
    input  wire                                         epoch,
    input  wire [                                 16:0] now,
    // buffer write
    input  wire                                         buf_full,
    output wire                                         wr_valid,
    output wire [                                 31:0] wr_hit,
    output wire [                                 16:0] wr_birth,
    // events
    output wire                                         ev_read,
    output wire                                         ev_empty,
    output wire                                         ev_disabled,
    output wire                                         ev_masked,
    output wire                                         ev_old_epoch,
    output wire                                         ev_late,
    output wire                                         ev_overflow,
    output wire                                         busy
);

    `include "ahs_cdb_defs.vh"

    // ------------------------------------------------------------------------
    // Local sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam PAIR_W  = (PAIRS > 1) ? $clog2(PAIRS) : 1;
    localparam LEAVES  = 1 << PAIR_W;
    localparam NODES   = 2 * LEAVES - 1;
    localparam TICK_W  = AHS_CDB_TICK_W;
    localparam TIME_W  = AHS_CDB_TIME_W;
    localparam HIT_W   = AHS_CDB_HIT_W;
    localparam LATENCY = AHS_CDB_READ_LATENCY;

    localparam integer      PAIRS_I   = PAIRS;
    localparam [PAIR_W-1:0] LAST_PAIR = PAIRS_I[PAIR_W-1:0] - 1'b1;
    // verilog_format: on

    genvar tree;
    genvar node;
    genvar pair;
    genvar stage;

    // ------------------------------------------------------------------------
    // Read pipeline
    // ------------------------------------------------------------------------
    // Stage 0 is the read on the port, stage LATENCY the clock in which its
    // hit comes back. The address of the last read is held between reads
    // and is the round-robin pointer. It resets to the last pair, so the
    // first search starts at pair 0.
    reg     [ LATENCY:0] read_q;
    reg     [PAIR_W-1:0] addr_q    [0:LATENCY];
    wire                 pick_any;
    wire    [PAIR_W-1:0] pick_pair;
    integer              step;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            read_q <= {(LATENCY + 1) {1'b0}};
            addr_q[0] <= LAST_PAIR;
            for (step = 1; step <= LATENCY; step = step + 1) begin
                addr_q[step] <= {PAIR_W{1'b0}};
            end
        end else begin
            read_q <= {read_q[LATENCY-1:0], pick_any};
            if (pick_any) begin
                addr_q[0] <= pick_pair;
            end
            for (step = 1; step <= LATENCY; step = step + 1) begin
                addr_q[step] <= addr_q[step-1];
            end
        end
    end

    assign eoc_read = read_q[0];
    assign eoc_addr = addr_q[0];

    // ------------------------------------------------------------------------
    // Requests
    // ------------------------------------------------------------------------
    // A pair's pending flag shows a read LATENCY clocks late, so the pairs
    // read in the last LATENCY clocks are left out.
    wire [PAIRS-1:0] recent;
    wire [PAIRS-1:0] eligible;
    wire [PAIRS-1:0] after_last;

    generate
        for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
            wire [LATENCY-1:0] hit_stage;

            for (stage = 0; stage < LATENCY; stage = stage + 1) begin : g_recent
                assign hit_stage[stage] = read_q[stage] && (addr_q[stage] == pair);
            end

            assign recent[pair] = |hit_stage;

            if (pair == 0) begin : g_first
                assign after_last[pair] = 1'b0;
            end else begin : g_later
                localparam [PAIR_W-1:0] PAIR_INDEX = pair;
                assign after_last[pair] = (PAIR_INDEX > addr_q[0]);
            end
        end
    endgenerate

    assign eligible = eoc_pending & ~recent;

    // ------------------------------------------------------------------------
    // Round-robin pick
    // ------------------------------------------------------------------------
    // Two first-one trees: tree 0 over the pairs after the last read, tree 1
    // over all. Heap order: node k joins nodes 2k + 1 and 2k + 2, the leaves
    // are the last LEAVES nodes, and the lower pair wins.
    wire [ PAIRS-1:0] tree_request[0:1];
    wire              tree_any    [0:1];
    wire [PAIR_W-1:0] tree_pair   [0:1];

    assign tree_request[0] = eligible & after_last;
    assign tree_request[1] = eligible;

    generate
        for (tree = 0; tree < 2; tree = tree + 1) begin : g_tree
            wire              found[0:NODES-1];
            wire [PAIR_W-1:0] first[0:NODES-1];

            for (node = 0; node < NODES; node = node + 1) begin : g_node
                if (node < LEAVES - 1) begin : g_join
                    assign found[node] = found[2*node+1] || found[2*node+2];
                    assign first[node] = found[2*node+1] ? first[2*node+1] : first[2*node+2];
                end else if (node - (LEAVES - 1) < PAIRS) begin : g_leaf
                    localparam integer LEAF = node - (LEAVES - 1);
                    localparam [PAIR_W-1:0] LEAF_PAIR = LEAF[PAIR_W-1:0];
                    assign found[node] = tree_request[tree][LEAF];
                    assign first[node] = LEAF_PAIR;
                end else begin : g_pad
                    assign found[node] = 1'b0;
                    assign first[node] = {PAIR_W{1'b0}};
                end
            end

            assign tree_any[tree]  = found[0];
            assign tree_pair[tree] = first[0];
        end
    endgenerate

    assign pick_any  = tree_any[1];
    assign pick_pair = tree_any[0] ? tree_pair[0] : tree_pair[1];

    // ------------------------------------------------------------------------
    // Return stage
    // ------------------------------------------------------------------------
    // A read that finds its EoC empty comes back with eoc_rvalid low, and
    // eoc_rvalid outside a returning read is ignored.
    reg              back_valid_q;
    reg              back_empty_q;
    reg [ HIT_W-1:0] back_hit_q;
    reg              back_epoch_q;
    reg [PAIR_W-1:0] back_pair_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            back_valid_q <= 1'b0;
            back_empty_q <= 1'b0;
            back_hit_q   <= {HIT_W{1'b0}};
            back_epoch_q <= 1'b0;
            back_pair_q  <= {PAIR_W{1'b0}};
        end else begin
            back_valid_q <= read_q[LATENCY] && eoc_rvalid;
            back_empty_q <= read_q[LATENCY] && !eoc_rvalid;
            if (read_q[LATENCY] && eoc_rvalid) begin
                back_hit_q   <= eoc_rhit;
                back_epoch_q <= eoc_repoch;
                back_pair_q  <= addr_q[LATENCY];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Classification
    // ------------------------------------------------------------------------
    wire [TICK_W-1:0] back_ts = back_hit_q[AHS_CDB_HIT_TS_LSB+:TICK_W];
    wire [TICK_W-1:0] age = tick - back_ts;
    wire [TIME_W-1:0] birth = now - {{(TIME_W - TICK_W) {1'b0}}, age};

    wire is_disabled = !cfg_enable;
    wire is_masked = !cfg_pair_enable[back_pair_q];
    wire is_old_epoch = (back_epoch_q != epoch);
    wire is_late = (age > cfg_age_limit);
    wire is_overflow = buf_full;

    wire drop_disabled = back_valid_q && is_disabled;
    wire drop_masked = back_valid_q && !is_disabled && is_masked;
    wire drop_old_epoch = back_valid_q && !is_disabled && !is_masked && is_old_epoch;
    wire drop_late = back_valid_q && !is_disabled && !is_masked && !is_old_epoch && is_late;
    wire              drop_overflow = back_valid_q && !is_disabled && !is_masked && !is_old_epoch
        && !is_late && is_overflow;
    wire              keep = back_valid_q && !is_disabled && !is_masked && !is_old_epoch && !is_late
        && !is_overflow;

    // ------------------------------------------------------------------------
    // Buffer write and events
    // ------------------------------------------------------------------------
    reg wr_valid_q;
    reg [HIT_W-1:0] wr_hit_q;
    reg [TIME_W-1:0] wr_birth_q;
    reg ev_read_q;
    reg ev_empty_q;
    reg ev_disabled_q;
    reg ev_masked_q;
    reg ev_old_epoch_q;
    reg ev_late_q;
    reg ev_overflow_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_valid_q     <= 1'b0;
            wr_hit_q       <= {HIT_W{1'b0}};
            wr_birth_q     <= {TIME_W{1'b0}};
            ev_read_q      <= 1'b0;
            ev_empty_q     <= 1'b0;
            ev_disabled_q  <= 1'b0;
            ev_masked_q    <= 1'b0;
            ev_old_epoch_q <= 1'b0;
            ev_late_q      <= 1'b0;
            ev_overflow_q  <= 1'b0;
        end else begin
            wr_valid_q <= keep;
            if (keep) begin
                wr_hit_q   <= back_hit_q;
                wr_birth_q <= birth;
            end
            ev_read_q      <= back_valid_q;
            ev_empty_q     <= back_empty_q;
            ev_disabled_q  <= drop_disabled;
            ev_masked_q    <= drop_masked;
            ev_old_epoch_q <= drop_old_epoch;
            ev_late_q      <= drop_late;
            ev_overflow_q  <= drop_overflow;
        end
    end

    assign wr_valid     = wr_valid_q;
    assign wr_hit       = wr_hit_q;
    assign wr_birth     = wr_birth_q;
    assign ev_read      = ev_read_q;
    assign ev_empty     = ev_empty_q;
    assign ev_disabled  = ev_disabled_q;
    assign ev_masked    = ev_masked_q;
    assign ev_old_epoch = ev_old_epoch_q;
    assign ev_late      = ev_late_q;
    assign ev_overflow  = ev_overflow_q;

    // A hit that may still reach the buffer
    assign busy         = wr_valid_q || (back_valid_q && cfg_enable);

endmodule
