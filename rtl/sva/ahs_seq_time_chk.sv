// ============================================================================
// ahs_seq_time_chk.sv : epoch start table checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_seq_time_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [29:0] read_seq,
    input wire        epoch_start,
    input wire        slice_issue,
    input wire [29:0] slice_base,
    input wire [ 7:0] slice_epoch,
    input wire        fifo_push,
    input wire        fifo_full,
    input wire        fifo_empty,
    input wire [37:0] fifo_head,
    input wire [31:0] ref_time,
    input wire [ 9:0] cfg_lateness,
    input wire [29:0] base,
    input wire [29:0] close_target,
    input wire        epoch_young,
    input wire [29:0] target_base
);

    // Only the sign of the difference is used.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [29:0] head_lead = fifo_head[29:0] - read_seq;
    /* verilator lint_on UNUSEDSIGNAL */
    wire        head_ok = fifo_empty || !head_lead[29];

    // ------------------------------------------------------------------------
    // Slice labels
    // ------------------------------------------------------------------------
    // Header epochs count modulo 256. The gap counts the epochs begun since
    // the epoch of the last label began, where the reset state stands for a
    // label of epoch 0 at base 0. While the gap stays below 256, a label's
    // epoch steps by no more than the gap and keeps its base when it does
    // not step.
    logic [29:0] label_base;
    logic [ 7:0] label_epoch;
    logic [ 8:0] gap;
    wire  [ 7:0] epoch_step = slice_epoch - label_epoch;
    wire         label_ok = gap[8] ||
        ((epoch_step <= gap[7:0]) && ((epoch_step != 8'd0) || (slice_base == label_base)));

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            label_base  <= 30'd0;
            label_epoch <= 8'd0;
            gap         <= 9'd0;
        end else begin
            if (slice_issue) begin
                label_base  <= slice_base;
                label_epoch <= slice_epoch;
            end

            if (gap[8]) begin
                gap <= gap;
            end else if (slice_issue) begin
                gap <= gap - 9'(epoch_step) + 9'(epoch_start);
            end else if (epoch_start) begin
                gap <= gap + 9'd1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Close target of one R
    // ------------------------------------------------------------------------
    // CT, the R < L flag and the base beside them leave two clocks after R
    // and L, and three after the base that was current with the offset of R.
    localparam HISTORY = 3;

    logic [31:0] ref_history [2];
    logic [ 9:0] late_history[2];
    logic [29:0] base_history[HISTORY];
    logic [ 1:0] history_fill;
    wire  [32:0] ref_late = {1'b0, ref_history[1]} - 33'(late_history[1]);
    wire         target_ok = (history_fill != 2'(HISTORY)) ||
        ((epoch_young == ref_late[32]) && (target_base == base_history[HISTORY-1]) &&
         (close_target == base_history[HISTORY-1] + ref_late[31:2]));

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            history_fill <= 2'd0;
            for (int i = 0; i < 2; i++) begin
                ref_history[i]  <= 32'd0;
                late_history[i] <= 10'd0;
            end
            for (int i = 0; i < HISTORY; i++) begin
                base_history[i] <= 30'd0;
            end
        end else begin
            if (history_fill != 2'(HISTORY)) begin
                history_fill <= history_fill + 2'd1;
            end
            ref_history[0]  <= ref_time;
            ref_history[1]  <= ref_history[0];
            late_history[0] <= cfg_lateness;
            late_history[1] <= late_history[0];
            base_history[0] <= base;
            for (int i = 1; i < HISTORY; i++) begin
                base_history[i] <= base_history[i-1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
    // Immediate forms for the formal tools, which take no concurrent
    // properties. The order proof leaves out the start table check.
`ifdef FORMAL
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!fifo_push || !fifo_full);
            assert (!slice_issue || label_ok);
            assert (target_ok);
        end
    end

`ifndef SEQ_ORDER_ONLY
    always @(posedge clk) begin
        if (rst_n) begin
            assert (head_ok);
        end
    end
`endif
`else

    a_epoch_room :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
    else $error("epoch start pushed into a full FIFO");

    a_epoch_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) head_ok)
    else $error("read pointer passed a pending epoch start");

    a_label_order :
    assert property (@(posedge clk) disable iff (!rst_n) slice_issue |-> label_ok)
    else $error("slice label epoch %0d base %0d after epoch %0d base %0d", slice_epoch, slice_base,
                label_epoch, label_base);

    a_target_one_r :
    assert property (@(posedge clk) disable iff (!rst_n) target_ok)
    else $error("close target 0x%08x, R < L flag %0d and base 0x%08x not of one R", close_target,
                epoch_young, target_base);

`endif

endmodule

bind ahs_seq_time ahs_seq_time_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_seq    (read_seq),
    .epoch_start (epoch_start),
    .slice_issue (slice_issue),
    .slice_base  (slice_base),
    .slice_epoch (slice_epoch),
    .fifo_push   (epoch_push),
    .fifo_full   (fifo_full),
    .fifo_empty  (fifo_empty),
    .fifo_head   (fifo_head),
    .ref_time    (ref_q),
    .cfg_lateness(cfg_lateness),
    .base        (base_q),
    .close_target(target_q),
    .epoch_young (target_young_q),
    .target_base (target_base_q)
);
