// ============================================================================
// ahs_tf_seed_scan_chk.sv : seed scan assertions
// ============================================================================
module ahs_tf_seed_scan_chk #(
    parameter H = 32
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 sq_take,
    input wire                 sr_valid,
    input wire [          1:0] sr_kind,
    input wire                 sr_seed_prev,
    input wire [      2*H-1:0] sr_inner,
    input wire [      2*H-1:0] sr_outer,
    input wire [      2*H-1:0] sr_first_outer,
    input wire [          3:0] sr_count,
    input wire                 sr_pop,
    input wire                 scan_idle,
    input wire                 issue,
    input wire [          1:0] issue_kind,
    input wire                 issue_prev,
    input wire [$clog2(H)-1:0] issue_index,
    input wire [  $clog2(H):0] seeds_prev,
    input wire [  $clog2(H):0] seeds_cur,
    input wire                 push,
    input wire [          4:0] fifo_used,
    input wire [          4:0] reserved
);

    // verilog_format: off
    localparam       INDEX_W      = $clog2(H);
    localparam       FIFO_DEPTH   = 16;
    localparam [1:0] KIND_TRACK   = 2'd0;
    localparam [1:0] KIND_HEADER  = 2'd1;
    localparam [1:0] KIND_TRAILER = 2'd2;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Checker state
    // ------------------------------------------------------------------------
    reg  armed_q;
    reg  active_q;
    wire checking;

    initial begin
        armed_q = 1'b0;
    end

    always @(posedge clk) begin
        armed_q <= 1'b1;
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            active_q <= 1'b0;
        end else begin
            active_q <= 1'b1;
        end
    end

    assign checking = armed_q && active_q;

    // Seeds issued in the current step and the last one
    reg               in_step_q;
    reg [        7:0] seeds_q;
    reg               last_prev_q;
    reg [INDEX_W-1:0] last_index_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_step_q    <= 1'b0;
            seeds_q      <= 8'd0;
            last_prev_q  <= 1'b0;
            last_index_q <= {INDEX_W{1'b0}};
        end else if (issue) begin
            if (issue_kind == KIND_HEADER) begin
                in_step_q <= 1'b1;
                seeds_q   <= 8'd0;
            end else if (issue_kind == KIND_TRAILER) begin
                in_step_q <= 1'b0;
            end else begin
                seeds_q      <= seeds_q + 8'd1;
                last_prev_q  <= issue_prev;
                last_index_q <= issue_index;
            end
        end
    end

    wire issue_seed = issue && (issue_kind == KIND_TRACK);
    wire next_in_half = (issue_prev == last_prev_q) && (issue_index == last_index_q + 1'b1);
    wire first_of_cur = last_prev_q && !issue_prev && (issue_index == {INDEX_W{1'b0}});
    wire first_of_step = (issue_index == {INDEX_W{1'b0}}) && (issue_prev == (seeds_prev != 0));
    wire [7:0] seeds_total = {{(7 - INDEX_W) {1'b0}}, seeds_prev} + {{(7 - INDEX_W) {1'b0}}, seeds_cur};
    wire record_seed = sr_valid && (sr_kind == KIND_TRACK);
    wire inner_prev_any = |sr_inner[H-1:0];
    wire outer_cur_any = |sr_outer[2*H-1:H];

    // ------------------------------------------------------------------------
    // Seed order: B - 1 in entry order, then B, framed by the markers
    // ------------------------------------------------------------------------
    a_header_between_steps :
    assert property (@(posedge clk) disable iff (!checking)
        issue && issue_kind == KIND_HEADER |-> !in_step_q && sq_take);

    a_seed_inside_step :
    assert property (@(posedge clk) disable iff (!checking) issue_seed |-> in_step_q);

    a_trailer_inside_step :
    assert property (@(posedge clk) disable iff (!checking) issue && issue_kind == KIND_TRAILER |-> in_step_q);

    a_kind_known :
    assert property (@(posedge clk) disable iff (!checking) issue |-> issue_kind != 2'd3);

    a_seed_sequence :
    assert property (@(posedge clk) disable iff (!checking)
        issue_seed |-> (seeds_q == 8'd0) ? first_of_step : (next_in_half || first_of_cur));

    a_every_seed_scanned :
    assert property (@(posedge clk) disable iff (!checking)
        issue && issue_kind == KIND_TRAILER |-> seeds_q == seeds_total);

    // ------------------------------------------------------------------------
    // Record FIFO
    // ------------------------------------------------------------------------
    a_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!checking) push |-> fifo_used < FIFO_DEPTH);

    a_fifo_level :
    assert property (@(posedge clk) disable iff (!checking) fifo_used <= FIFO_DEPTH);

    a_reserve_bound :
    assert property (@(posedge clk) disable iff (!checking) reserved <= FIFO_DEPTH && fifo_used <= reserved);

    a_pop_only_valid :
    assert property (@(posedge clk) disable iff (!checking) sr_pop |-> sr_valid);

    a_idle_empty :
    assert property (@(posedge clk) disable iff (!checking) scan_idle |-> !sr_valid);

    // ------------------------------------------------------------------------
    // Records of seeds
    // ------------------------------------------------------------------------
    a_record_has_pair :
    assert property (@(posedge clk) disable iff (!checking)
        record_seed |-> sr_count != 4'd0 && sr_inner != {2 * H{1'b0}} && sr_first_outer != {2 * H{1'b0}});

    // Exactly once: a seed of B - 1 keeps an inner hit of B - 1 only when an
    // outer hit of B matches, and its first inner hit takes outer hits of B
    a_prev_inner_needs_cur_outer :
    assert property (@(posedge clk) disable iff (!checking)
        record_seed && sr_seed_prev && inner_prev_any |-> outer_cur_any);

    a_prev_pair_masked :
    assert property (@(posedge clk) disable iff (!checking)
        record_seed && sr_seed_prev && inner_prev_any |-> sr_first_outer[H-1:0] == {H{1'b0}});

    a_first_outer_subset :
    assert property (@(posedge clk) disable iff (!checking) record_seed |-> (sr_first_outer & ~sr_outer) == 0);

endmodule

bind ahs_tf_seed_scan ahs_tf_seed_scan_chk #(
    .H(H)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sq_take       (sq_take),
    .sr_valid      (sr_valid),
    .sr_kind       (sr_kind),
    .sr_seed_prev  (sr_seed_prev),
    .sr_inner      (sr_inner),
    .sr_outer      (sr_outer),
    .sr_first_outer(sr_first_outer),
    .sr_count      (sr_count),
    .sr_pop        (sr_pop),
    .scan_idle     (scan_idle),
    .issue         (issue),
    .issue_kind    (issue_kind),
    .issue_prev    (state_q == SCAN_PREV),
    .issue_index   (seed_index_q),
    .seeds_prev    (seeds_prev_q),
    .seeds_cur     (seeds_cur_q),
    .push          (push),
    .fifo_used     (fifo_used_q),
    .reserved      (reserved_q)
);
