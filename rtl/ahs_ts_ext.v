// ============================================================================
// ahs_ts_ext.v : timestamp unwrap and window classification
// ============================================================================
// BUCKETS is kept with the other build parameters although the window end
// arrives precomputed from the sequencer.
/* verilator lint_off UNUSEDPARAM */
module ahs_ts_ext #(
    parameter LINK_ID = 0,
    parameter BUCKETS = 256
) (
    input wire clk,
    input wire rst_n,

    input  wire        in_valid,
    input  wire [34:0] in_data,
    output wire        in_ready,

    // time base and window
    input wire [31:0] ref_time,
    input wire        time_valid,
    input wire [29:0] seq_base,
    input wire [29:0] close_seq,
    input wire [29:0] window_end,

    // to the bank router
    output wire        out_valid,
    output wire [29:0] out_seq,
    output wire [26:0] out_entry,
    input  wire        out_ready,

    // run marker held at the head
    output wire        mk_valid,
    output wire [ 1:0] mk_cmd,
    output wire [31:0] mk_offset,
    input  wire        mk_release,
    input  wire        link_reset,

    output wire ev_late,
    output wire ev_early
);
    /* verilator lint_on UNUSEDPARAM */

    // The shared include holds more names than this unit uses.
    /* verilator lint_off UNUSEDPARAM */
    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // The output queue takes every hit in flight, so the input is granted
    // from registers alone and out_ready never reaches in_ready.
    // verilog_format: off
    localparam [AHS_LINK_W-1:0] LINK_NUM   = LINK_ID[AHS_LINK_W-1:0];
    localparam                  EPOCH_HI_W = AHS_TIME_W - AHS_TS_W;
    localparam                  HIT_W      = AHS_COL_W + AHS_ROW_W + AHS_TOT_W;
    localparam                  OUT_W      = AHS_SEQ_W + AHS_ENTRY_W;
    localparam                  MARKER_W   = AHS_FIFO_SUB_MSB + 1;
    localparam                  SELECT_W   = 2;
    localparam                  OUT_DEPTH  = 4;
    localparam                  OUT_PTR_W  = 2;
    localparam                  OUT_CNT_W  = 3;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Input
    // ------------------------------------------------------------------------
    reg                 alive_q;
    reg                 valid_a;
    reg                 valid_b;
    reg [OUT_CNT_W-1:0] out_count;
    reg                 mk_held;
    reg [ MARKER_W-1:0] mk_data;

    wire [OUT_CNT_W-1:0] in_flight = out_count
        + {{(OUT_CNT_W - 1) {1'b0}}, valid_a}
        + {{(OUT_CNT_W - 1) {1'b0}}, valid_b};

    // verilog_format: off
    wire in_take   = in_valid & in_ready;
    wire in_marker = in_data[AHS_FIFO_MARK_BIT];
    wire in_hit    = in_take & ~in_marker;
    // verilog_format: on

    assign in_ready = alive_q & ~mk_held & (in_flight < OUT_DEPTH);

    // ------------------------------------------------------------------------
    // Stage A: unwrap against R
    // ------------------------------------------------------------------------
    // With d = (t - R[10:0]) mod 2048, T keeps t as its low bits and its
    // upper bits are R[31:11] plus the borrow of d minus one when d lies
    // beyond the margin. Only an increment or decrement of 21 bits is left.
    // verilog_format: off
    wire [AHS_TS_W-1:0]   in_ts         = in_data[AHS_RAW_TS_LSB+:AHS_TS_W];
    wire [AHS_TS_W:0]     delta         = {1'b0, in_ts} - {1'b0, ref_time[AHS_TS_W-1:0]};
    wire                  borrow        = delta[AHS_TS_W];
    wire                  beyond_margin = (delta[AHS_TS_W-1:0] > AHS_MARGIN[AHS_TS_W-1:0]);

    wire [EPOCH_HI_W-1:0] ref_hi        = ref_time[AHS_TIME_W-1:AHS_TS_W];
    wire [EPOCH_HI_W-1:0] ref_hi_up     = ref_hi + {{(EPOCH_HI_W - 1) {1'b0}}, 1'b1};
    wire [EPOCH_HI_W-1:0] ref_hi_down   = ref_hi - {{(EPOCH_HI_W - 1) {1'b0}}, 1'b1};
    wire [SELECT_W-1:0]   unwrap_sel    = {borrow, beyond_margin};
    // verilog_format: on

    reg  [EPOCH_HI_W-1:0] time_hi;

    always @(*) begin
        case (unwrap_sel)
            2'b10:   time_hi = ref_hi_up;
            2'b01:   time_hi = ref_hi_down;
            default: time_hi = ref_hi;
        endcase
    end

    reg [AHS_TIME_W-1:0] time_a;
    reg                  old_a;
    reg [     HIT_W-1:0] hit_a;

    always @(posedge clk) begin
        if (in_hit) begin
            time_a <= {time_hi, in_ts};
            old_a <= in_data[AHS_FIFO_OLD_BIT];
            hit_a <= {
                in_data[AHS_RAW_COL_LSB+:AHS_COL_W],
                in_data[AHS_RAW_ROW_LSB+:AHS_ROW_W],
                in_data[AHS_RAW_TOT_LSB+:AHS_TOT_W]
            };
        end
    end

    // ------------------------------------------------------------------------
    // Stage B: sequence number
    // ------------------------------------------------------------------------
    reg [ AHS_SEQ_W-1:0] seq_b;
    reg [AHS_FINE_W-1:0] fine_b;
    reg                  old_b;
    reg [     HIT_W-1:0] hit_b;

    always @(posedge clk) begin
        if (valid_a) begin
            seq_b  <= time_a[AHS_TIME_W-1:AHS_FINE_W] + seq_base;
            fine_b <= time_a[AHS_FINE_W-1:0];
            old_b  <= old_a;
            hit_b  <= hit_a;
        end
    end

    // ------------------------------------------------------------------------
    // Stage C: classify against C and P + BUCKETS
    // ------------------------------------------------------------------------
    // verilog_format: off
    wire [AHS_SEQ_W-1:0] to_close = seq_b - close_seq;
    wire [AHS_SEQ_W-1:0] to_end   = seq_b - window_end;

    wire                 late     = old_b | ~time_valid | to_close[AHS_SEQ_W-1];
    wire                 early    = ~late & ~to_end[AHS_SEQ_W-1];
    wire                 push     = valid_b & ~late & ~early;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Output queue
    // ------------------------------------------------------------------------
    reg  [    OUT_W-1:0] out_mem    [0:OUT_DEPTH-1];
    reg  [OUT_PTR_W-1:0] out_wr_ptr;
    reg  [OUT_PTR_W-1:0] out_rd_ptr;

    wire pop = out_valid & out_ready;

    always @(posedge clk) begin
        if (push) begin
            out_mem[out_wr_ptr] <= {seq_b, LINK_NUM, hit_b, fine_b};
        end
    end

    assign out_valid = (out_count != {OUT_CNT_W{1'b0}}) & ~link_reset;
    assign out_seq   = out_mem[out_rd_ptr][OUT_W-1:AHS_ENTRY_W];
    assign out_entry = out_mem[out_rd_ptr][AHS_ENTRY_W-1:0];

    // ------------------------------------------------------------------------
    // Control
    // ------------------------------------------------------------------------
    // While the link domain is in reset every stage is emptied with no drop
    // event, like the crossing FIFO ahead of it. The flush that follows the
    // reset then finds every hit that will reach the router, and a marker of
    // the cancelled command goes with the rest.
    reg ev_late_q;
    reg ev_early_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alive_q    <= 1'b0;
            valid_a    <= 1'b0;
            valid_b    <= 1'b0;
            out_count  <= {OUT_CNT_W{1'b0}};
            out_wr_ptr <= {OUT_PTR_W{1'b0}};
            out_rd_ptr <= {OUT_PTR_W{1'b0}};
            mk_held    <= 1'b0;
            ev_late_q  <= 1'b0;
            ev_early_q <= 1'b0;
        end else if (link_reset) begin
            alive_q    <= 1'b1;
            valid_a    <= 1'b0;
            valid_b    <= 1'b0;
            out_count  <= {OUT_CNT_W{1'b0}};
            out_wr_ptr <= {OUT_PTR_W{1'b0}};
            out_rd_ptr <= {OUT_PTR_W{1'b0}};
            mk_held    <= 1'b0;
            ev_late_q  <= 1'b0;
            ev_early_q <= 1'b0;
        end else begin
            alive_q    <= 1'b1;
            valid_a    <= in_hit;
            valid_b    <= valid_a;
            ev_late_q  <= valid_b & late;
            ev_early_q <= valid_b & early;

            if (push) begin
                out_wr_ptr <= out_wr_ptr + {{(OUT_PTR_W - 1) {1'b0}}, 1'b1};
            end
            if (pop) begin
                out_rd_ptr <= out_rd_ptr + {{(OUT_PTR_W - 1) {1'b0}}, 1'b1};
            end
            if (push && !pop) begin
                out_count <= out_count + {{(OUT_CNT_W - 1) {1'b0}}, 1'b1};
            end else if (pop && !push) begin
                out_count <= out_count - {{(OUT_CNT_W - 1) {1'b0}}, 1'b1};
            end

            if (in_take && in_marker) begin
                mk_held <= 1'b1;
            end else if (mk_release && mk_valid) begin
                mk_held <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Run marker
    // ------------------------------------------------------------------------
    // The marker waits at the input until every hit ahead of it has been
    // taken by the router or has had its drop event.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            mk_data <= {MARKER_W{1'b0}};
        end else if (in_take && in_marker) begin
            mk_data <= in_data[AHS_FIFO_SUB_MSB:0];
        end
    end

    assign mk_valid  = mk_held & ~link_reset & ~valid_a & ~valid_b & ~out_valid
        & ~ev_late_q & ~ev_early_q;
    assign mk_cmd = mk_data[AHS_FIFO_SUB_MSB:AHS_FIFO_SUB_LSB];
    assign mk_offset = mk_data[AHS_TIME_W-1:0];

    assign ev_late = ev_late_q;
    assign ev_early = ev_early_q;

endmodule
