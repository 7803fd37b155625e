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
    input wire        fifo_push,
    input wire        fifo_full,
    input wire        fifo_empty,
    input wire [37:0] fifo_head
);

    // Only the sign of the difference is used.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [29:0] head_lead = fifo_head[29:0] - read_seq;
    /* verilator lint_on UNUSEDSIGNAL */
    wire        head_ok = fifo_empty || !head_lead[29];

    // ------------------------------------------------------------------------
    // Epoch start table
    // ------------------------------------------------------------------------
    a_epoch_room :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
    else $error("epoch start pushed into a full FIFO");

    a_epoch_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) head_ok)
    else $error("read pointer passed a pending epoch start");

`ifdef FORMAL
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!fifo_push || !fifo_full);
            assert (head_ok);
        end
    end
`endif

endmodule

bind ahs_seq_time ahs_seq_time_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_seq  (read_seq),
    .fifo_push (epoch_push),
    .fifo_full (fifo_full),
    .fifo_empty(fifo_empty),
    .fifo_head (fifo_head)
);
