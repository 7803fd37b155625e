// ============================================================================
// ahs_link_cdc_chk.sv : crossing FIFO pointer and handshake checks
// ============================================================================
module ahs_link_cdc_chk #(
    parameter DEPTH = 64,
    parameter WIDTH = 35
) (
    input wire                   wr_clk,
    input wire                   wr_hold,
    input wire                   wr_clear,
    input wire                   wr_push,
    input wire                   wr_commit,
    input wire                   wr_rollback,
    input wire                   wr_full,
    input wire [$clog2(DEPTH):0] wr_speculative_ptr,
    input wire [$clog2(DEPTH):0] wr_commit_ptr,
    input wire [$clog2(DEPTH):0] wr_published_ptr,
    input wire [$clog2(DEPTH):0] wr_published_gray,
    input wire [$clog2(DEPTH):0] wr_rd_ptr,
    input wire                   rd_clk,
    input wire                   rd_hold,
    input wire                   rd_clear,
    input wire                   rd_valid,
    input wire [      WIDTH-1:0] rd_data,
    input wire                   rd_ready,
    input wire                   rd_fetch,
    input wire [$clog2(DEPTH):0] rd_published_sync,
    input wire [$clog2(DEPTH):0] rd_wr_ptr,
    input wire [$clog2(DEPTH):0] rd_ptr
);

    localparam PTR_W = $clog2(DEPTH) + 1;

    function automatic [PTR_W-1:0] gray_to_bin(input [PTR_W-1:0] gray);
        for (int bit_index = PTR_W - 1; bit_index >= 0; bit_index--) begin
            gray_to_bin[bit_index] = ^(gray >> bit_index);
        end
    endfunction

    // The pointers start from an unknown state and are defined only after
    // the first clear of their own half. The checks start one edge later,
    // because disable iff sees the current value of the arming flag.
    logic wr_cleared;
    logic rd_cleared;
    logic wr_armed;
    logic rd_armed;

    initial begin
        wr_cleared = 1'b0;
        rd_cleared = 1'b0;
        wr_armed   = 1'b0;
        rd_armed   = 1'b0;
    end

    always @(posedge wr_clk) begin
        if (wr_clear) begin
            wr_cleared <= 1'b1;
        end
        wr_armed <= wr_cleared;
    end

    always @(posedge rd_clk) begin
        if (rd_clear) begin
            rd_cleared <= 1'b1;
        end
        rd_armed <= rd_cleared;
    end

    wire  [PTR_W-1:0] wr_used = wr_speculative_ptr - wr_rd_ptr;
    wire  [PTR_W-1:0] wr_committed = wr_commit_ptr - wr_rd_ptr;
    wire  [PTR_W-1:0] wr_published = wr_published_ptr - wr_rd_ptr;
    wire  [PTR_W-1:0] rd_sync_ptr = gray_to_bin(rd_published_sync);
    wire  [PTR_W-1:0] rd_level = rd_wr_ptr - rd_ptr;

    logic [PTR_W-1:0] rd_sync_prev;

    always @(posedge rd_clk) begin
        rd_sync_prev <= rd_sync_ptr;
    end

    wire [PTR_W-1:0] rd_sync_step = rd_sync_ptr - rd_sync_prev;
    wire [PTR_W-1:0] rd_sync_lead = wr_published_ptr - rd_sync_prev;

    // Properties keep their layout, because the formatter splits calls such as
    // $past and $stable across lines.
    // verilog_format: off
    // ------------------------------------------------------------------------
    // Write side
    // ------------------------------------------------------------------------
    a_commit_rollback_exclusive :
    assert property (@(posedge wr_clk) disable iff (!wr_armed || wr_clear)
        !(wr_commit && wr_rollback))
    else $error("commit and rollback in one cycle");

    a_full_while_hold :
    assert property (@(posedge wr_clk) disable iff (!wr_armed || wr_clear)
        wr_hold |-> wr_full)
    else $error("wr_full low while the crossing holds");

    // The read half is cleared first, so the order is checked only while
    // the crossing runs.
    a_pointer_order :
    assert property (@(posedge wr_clk) disable iff (!wr_armed || wr_clear || wr_hold)
        (wr_published <= wr_committed) && (wr_committed <= wr_used) && (wr_used <= DEPTH))
    else $error("published, committed and speculative pointers out of order");

    a_published_one_bit :
    assert property (@(posedge wr_clk) disable iff (!wr_armed || wr_clear)
        $past(wr_armed && !wr_clear) |-> $countones(wr_published_gray ^ $past(wr_published_gray)) <= 1)
    else $error("published gray pointer changed more than one bit");

    a_published_gray_matches :
    assert property (@(posedge wr_clk) disable iff (!wr_armed || wr_clear)
        gray_to_bin(wr_published_gray) == wr_published_ptr)
    else $error("published gray pointer differs from its binary copy");

    a_speculative_moves_on_push :
    assert property (@(posedge wr_clk) disable iff (!wr_armed || wr_clear)
        !wr_clear && !wr_rollback && !(wr_push && !wr_full) |=> wr_clear || $stable(wr_speculative_ptr))
    else $error("speculative pointer moved without an accepted push or rollback");

    // ------------------------------------------------------------------------
    // Read side
    // ------------------------------------------------------------------------
    // The write half may clear its pointers while this half only holds (a
    // reset that restarts the handshake), so the step is checked while the
    // read half runs. The synchronized pointer must be a value the published
    // pointer has held since the last read clock. A read clock that pauses
    // while the writer publishes can see a step of several entries.
    a_sync_pointer_step :
    assert property (@(posedge rd_clk) disable iff (!rd_armed || rd_clear || rd_hold)
        $past(rd_armed && !rd_clear) |-> rd_sync_step <= rd_sync_lead)
    else $error("synchronized pointer outside the values published since the last read clock");

    a_no_read_when_empty :
    assert property (@(posedge rd_clk) disable iff (!rd_armed || rd_clear)
        rd_fetch |-> (rd_level != 0) && (rd_level <= DEPTH))
    else $error("entry fetched beyond the published pointer");

    a_empty_while_hold :
    assert property (@(posedge rd_clk) disable iff (!rd_armed || rd_clear)
        rd_hold |-> !rd_valid)
    else $error("rd_valid high while the crossing holds");

    a_data_stable :
    assert property (@(posedge rd_clk) disable iff (!rd_armed || rd_clear)
        rd_valid && !rd_ready |=> rd_hold || (rd_valid && $stable(rd_data)))
    else $error("read data changed or withdrawn while waiting");
    // verilog_format: on

endmodule

bind ahs_link_cdc ahs_link_cdc_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (
    .wr_clk            (wr_clk),
    .wr_hold           (wr_hold),
    .wr_clear          (wr_clear),
    .wr_push           (wr_push),
    .wr_commit         (wr_commit),
    .wr_rollback       (wr_rollback),
    .wr_full           (wr_full),
    .wr_speculative_ptr(wr_speculative_ptr),
    .wr_commit_ptr     (wr_commit_ptr),
    .wr_published_ptr  (wr_published_ptr),
    .wr_published_gray (wr_published_gray),
    .wr_rd_ptr         (wr_rd_ptr),
    .rd_clk            (rd_clk),
    .rd_hold           (rd_hold),
    .rd_clear          (rd_clear),
    .rd_valid          (rd_valid),
    .rd_data           (rd_data),
    .rd_ready          (rd_ready),
    .rd_fetch          (rd_fetch),
    .rd_published_sync (rd_published_sync),
    .rd_wr_ptr         (rd_wr_ptr),
    .rd_ptr            (rd_ptr)
);
