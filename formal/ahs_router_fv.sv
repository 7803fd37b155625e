// ============================================================================
// ahs_router_fv.sv : bank router proof, one tracked hit
// ============================================================================
module ahs_router_fv #(
    parameter LANES = 1
) (
    input wire                clk,
    input wire                rst_n,
    input wire [   LANES-1:0] in_valid,
    input wire [LANES*27-1:0] in_entry,
    input wire [   LANES-1:0] in_ready,
    input wire                st_valid,
    input wire [         1:0] st_op,
    input wire [        26:0] st_entry,
    input wire                st_ready
);

    // verilog_format: off
    localparam       DEPTH   = 8;
    localparam [1:0] OP_HIT  = 2'd0;
    localparam [1:0] OP_LOST = 2'd1;
    // verilog_format: on

    integer lane;
    integer slot;

    // Reset in the first cycle
    reg started_q = 1'b0;

    always @(posedge clk) begin
        started_q <= 1'b1;
    end

    always @(*) begin
        if (!started_q) begin
            assume (!rst_n);
        end
    end

    // A register that keeps its value and has no reset starts from any
    // value, which makes it a free constant for the proof.
    reg [26:0] track_entry;

    always @(posedge clk) begin
        track_entry <= track_entry;
    end

    // ------------------------------------------------------------------------
    // Shadow of the tracked hit
    // ------------------------------------------------------------------------
    // Flags follow the tracked hit through the stages and the output FIFO,
    // and every copy of its entry must sit where the shadow says.
    wire [3:0] fifo_wr = ahs_bank_router.fifo_wr_q;
    wire [3:0] fifo_rd = ahs_bank_router.fifo_rd_q;
    wire [3:0] fifo_level = fifo_wr - fifo_rd;
    wire [3:0] stage_level = ahs_bank_router.s0_valid_q + ahs_bank_router.s1_valid_q
                             + ahs_bank_router.s2_valid_q;

    reg in_q;
    reg done_q;
    reg at_s0_q;
    reg at_s1_q;
    reg at_s2_q;
    reg at_fifo_q;
    reg [3:0] slot_q;
    reg in_now;
    wire pop = st_valid && st_ready;
    wire leaves = at_fifo_q && pop && (fifo_rd == slot_q);
    wire dropped = at_s2_q && ahs_bank_router.hit_late;
    wire pushed = at_s2_q && !ahs_bank_router.hit_late;

    always @(*) begin
        in_now = 1'b0;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (in_valid[lane] && in_ready[lane] && in_entry[lane*27+:27] == track_entry) begin
                in_now = 1'b1;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_q      <= 1'b0;
            done_q    <= 1'b0;
            at_s0_q   <= 1'b0;
            at_s1_q   <= 1'b0;
            at_s2_q   <= 1'b0;
            at_fifo_q <= 1'b0;
            slot_q    <= 4'd0;
        end else begin
            in_q    <= in_q | in_now;
            at_s0_q <= in_now;
            at_s1_q <= at_s0_q;
            at_s2_q <= at_s1_q;
            if (pushed) begin
                at_fifo_q <= 1'b1;
                slot_q    <= fifo_wr;
            end else if (leaves) begin
                at_fifo_q <= 1'b0;
            end
            if (dropped || leaves) begin
                done_q <= 1'b1;
            end
        end
    end

    // The tracked entry enters at most once
    always @(*) begin
        if (in_q) begin
            assume (!in_now);
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    wire [58:0] slot_word = ahs_bank_router.fifo_mem[slot_q[2:0]];
    wire out_tracked = pop && (st_op == OP_HIT || st_op == OP_LOST) && (st_entry == track_entry);

    always @(*) begin
        if (rst_n && started_q) begin
            // occupancy
            assert (fifo_level <= DEPTH);
            assert (ahs_bank_router.used_q == stage_level + fifo_level);

            // the shadow sits on the tracked entry, in one place only
            assert ({2'd0, at_s0_q} + at_s1_q + at_s2_q + at_fifo_q + done_q == {2'd0, in_q});
            if (at_s0_q) begin
                assert (ahs_bank_router.s0_valid_q && ahs_bank_router.s0_hit_q);
                assert (ahs_bank_router.s0_entry_q == track_entry);
            end
            if (at_s1_q) begin
                assert (ahs_bank_router.s1_valid_q && ahs_bank_router.s1_hit_q);
                assert (ahs_bank_router.s1_entry_q == track_entry);
            end
            if (at_s2_q) begin
                assert (ahs_bank_router.s2_valid_q && ahs_bank_router.s2_hit_q);
                assert (ahs_bank_router.s2_entry_q == track_entry);
            end
            if (at_fifo_q) begin
                assert (((slot_q - fifo_rd) & 4'hF) < fifo_level);
                assert (slot_word[26:0] == track_entry);
                assert (slot_word[58:57] == OP_HIT || slot_word[58:57] == OP_LOST);
            end

            // nothing else carries the entry, so it is never duplicated
            if (ahs_bank_router.s0_valid_q && ahs_bank_router.s0_hit_q
                && ahs_bank_router.s0_entry_q == track_entry) begin
                assert (at_s0_q);
            end
            if (ahs_bank_router.s1_valid_q && ahs_bank_router.s1_hit_q
                && ahs_bank_router.s1_entry_q == track_entry) begin
                assert (at_s1_q);
            end
            if (ahs_bank_router.s2_valid_q && ahs_bank_router.s2_hit_q
                && ahs_bank_router.s2_entry_q == track_entry) begin
                assert (at_s2_q);
            end
            for (slot = 0; slot < DEPTH; slot = slot + 1) begin
                if (((slot[3:0] - fifo_rd[2:0]) & 4'h7) < fifo_level
                    && ahs_bank_router.fifo_mem[slot][26:0] == track_entry
                    && ahs_bank_router.fifo_mem[slot][58:57] <= OP_LOST) begin
                    assert (at_fifo_q && slot_q[2:0] == slot[2:0]);
                end
            end
            if (out_tracked) begin
                assert (leaves);
            end
        end
    end

endmodule

bind ahs_bank_router ahs_router_fv #(
    .LANES(LANES)
) u_router_fv (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_entry(in_entry),
    .in_ready(in_ready),
    .st_valid(st_valid),
    .st_op   (st_op),
    .st_entry(st_entry),
    .st_ready(st_ready)
);
