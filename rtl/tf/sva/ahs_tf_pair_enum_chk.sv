// ============================================================================
// ahs_tf_pair_enum_chk.sv : pair enumerator assertions
// ============================================================================
module ahs_tf_pair_enum_chk #(
    parameter H         = 32,
    parameter OUT_DEPTH = 64
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       sr_valid,
    input wire [                1:0] sr_kind,
    input wire                       sr_pop,
    input wire                       fit_credit,
    input wire                       out_credit,
    input wire                       sd_valid,
    input wire [                1:0] sd_slot,
    input wire                       fi_valid,
    input wire [                1:0] fi_kind,
    input wire [                2:0] fi_prev,
    input wire                       enum_idle,
    input wire                       fire,
    input wire                       fire_pair,
    input wire                       load,
    input wire [$clog2(OUT_DEPTH):0] credit,
    input wire                       seed_prev,
    input wire [      $clog2(H)-1:0] seed_index,
    input wire                       outer_found,
    input wire [        $clog2(H):0] inner_number,
    input wire [        $clog2(H):0] outer_number,
    input wire                       e1_valid,
    input wire [                1:0] cur_kind,
    input wire [                1:0] cur_slot,
    input wire                       cur_valid,
    input wire                       issue_load,
    input wire [                1:0] head_kind,
    input wire                       head_seed_prev,
    input wire [      $clog2(H)-1:0] head_seed_index,
    input wire [                3:0] head_left,
    input wire [            2*H-1:0] head_vector
);

    // verilog_format: off
    localparam       INDEX_W      = $clog2(H);
    localparam       NUMBER_W     = INDEX_W + 1;
    localparam       CREDIT_W     = $clog2(OUT_DEPTH) + 1;
    localparam [1:0] KIND_TRACK   = 2'd0;
    localparam [1:0] KIND_HEADER  = 2'd1;
    localparam [1:0] KIND_TRAILER = 2'd2;

    localparam integer        OUT_DEPTH_I = OUT_DEPTH;
    localparam [CREDIT_W-1:0] CREDIT_MAX  = OUT_DEPTH_I[CREDIT_W-1:0];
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

    // Items seen by the fit, the slot of the open step and the last pair of
    // the seed at the issue stage
    reg in_step_q;
    reg issue_in_step_q;
    reg [1:0] issue_slot_q;
    reg pair_seen_q;
    reg [2*NUMBER_W-1:0] last_pair_q;

    wire [2*NUMBER_W-1:0] pair = {inner_number, outer_number};
    wire same_seed = cur_valid && (cur_kind == KIND_TRACK) && (head_kind == KIND_TRACK)
        && (head_seed_prev == seed_prev) && (head_seed_index == seed_index);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_step_q       <= 1'b0;
            issue_in_step_q <= 1'b0;
            issue_slot_q    <= 2'd0;
            pair_seen_q     <= 1'b0;
            last_pair_q     <= {2 * NUMBER_W{1'b0}};
        end else begin
            if (fi_valid && (fi_kind == KIND_HEADER)) begin
                in_step_q <= 1'b1;
            end else if (fi_valid && (fi_kind == KIND_TRAILER)) begin
                in_step_q <= 1'b0;
            end

            if (fire && (cur_kind == KIND_HEADER)) begin
                issue_in_step_q <= 1'b1;
                issue_slot_q    <= cur_slot;
            end else if (fire && (cur_kind == KIND_TRAILER)) begin
                issue_in_step_q <= 1'b0;
            end

            if (fire_pair) begin
                pair_seen_q <= 1'b1;
                last_pair_q <= pair;
            end
            if (issue_load && !same_seed) begin
                pair_seen_q <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Credits
    // ------------------------------------------------------------------------
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!checking) credit <= CREDIT_MAX);

    a_issue_with_credit :
    assert property (@(posedge clk) disable iff (!checking) fire |-> credit != {CREDIT_W{1'b0}});

    a_no_return_beyond_depth :
    assert property (@(posedge clk) disable iff (!checking)
        credit == CREDIT_MAX && !fire |-> !fit_credit && !out_credit);

    // ------------------------------------------------------------------------
    // Items in step order
    // ------------------------------------------------------------------------
    a_header_between_steps :
    assert property (@(posedge clk) disable iff (!checking) fi_valid && fi_kind == KIND_HEADER |-> !in_step_q);

    a_track_inside_step :
    assert property (@(posedge clk) disable iff (!checking) fi_valid && fi_kind == KIND_TRACK |-> in_step_q);

    a_trailer_inside_step :
    assert property (@(posedge clk) disable iff (!checking) fi_valid && fi_kind == KIND_TRAILER |-> in_step_q);

    a_fit_kind_known :
    assert property (@(posedge clk) disable iff (!checking) fi_valid |-> fi_kind != 2'd3);

    a_step_ends_own_slot :
    assert property (@(posedge clk) disable iff (!checking) sd_valid |-> issue_in_step_q && sd_slot == issue_slot_q);

    // The step ends when its trailer issues, after every candidate of it
    a_step_ends_at_trailer :
    assert property (@(posedge clk) disable iff (!checking) sd_valid |-> fire && cur_kind == KIND_TRAILER);

    a_record_kind_known :
    assert property (@(posedge clk) disable iff (!checking) load |-> sr_valid && sr_kind != 2'd3);

    a_pop_on_load :
    assert property (@(posedge clk) disable iff (!checking) sr_pop == load);

    // ------------------------------------------------------------------------
    // Groups from the narrowing
    // ------------------------------------------------------------------------
    a_group_has_pair :
    assert property (@(posedge clk) disable iff (!checking)
        issue_load && head_kind == KIND_TRACK |-> head_left != 4'd0 && head_vector != {2 * H{1'b0}});

    // ------------------------------------------------------------------------
    // Pairs
    // ------------------------------------------------------------------------
    a_pair_exists :
    assert property (@(posedge clk) disable iff (!checking) fire_pair |-> outer_found);

    a_pair_order :
    assert property (@(posedge clk) disable iff (!checking) fire_pair && pair_seen_q |-> pair > last_pair_q);

    // Exactly once: a seed of B - 1 never pairs two hits of B - 1
    a_exactly_once_issue :
    assert property (@(posedge clk) disable iff (!checking)
        fire_pair && seed_prev && !inner_number[INDEX_W] |-> outer_number[INDEX_W]);

    a_exactly_once_fit :
    assert property (@(posedge clk) disable iff (!checking) fi_valid && fi_kind == KIND_TRACK |-> fi_prev != 3'b111);

    a_idle_quiet :
    assert property (@(posedge clk) disable iff (!checking)
        enum_idle |-> !fire && !e1_valid && !fi_valid && !cur_valid);

endmodule

bind ahs_tf_pair_enum ahs_tf_pair_enum_chk #(
    .H        (H),
    .OUT_DEPTH(OUT_DEPTH)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sr_valid       (sr_valid),
    .sr_kind        (sr_kind),
    .sr_pop         (sr_pop),
    .fit_credit     (fit_credit),
    .out_credit     (out_credit),
    .sd_valid       (sd_valid),
    .sd_slot        (sd_slot),
    .fi_valid       (fi_valid),
    .fi_kind        (fi_kind),
    .fi_prev        (fi_prev),
    .enum_idle      (enum_idle),
    .fire           (fire),
    .fire_pair      (fire_pair),
    .load           (u_narrow.load),
    .credit         (credit_q),
    .seed_prev      (seed_prev_q),
    .seed_index     (seed_index_q),
    .outer_found    (|outer_bit),
    .inner_number   (inner_number_q),
    .outer_number   (outer_number),
    .e1_valid       (e1_valid_q),
    .cur_kind       (cur_kind_q),
    .cur_slot       (cur_slot_q),
    .cur_valid      (cur_valid_q),
    .issue_load     (issue_load),
    .head_kind      (head_kind),
    .head_seed_prev (head_seed_prev),
    .head_seed_index(head_seed_index),
    .head_left      (head_left),
    .head_vector    (head_vector)
);
