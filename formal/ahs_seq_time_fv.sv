// ============================================================================
// ahs_seq_time_fv.sv : epoch table environment and invariants
// ============================================================================
module ahs_seq_time_fv (
    input wire clk,
    input wire rst_n,
    input wire epoch_start,
    input wire epoch_room
);

    localparam DEPTH = 4;

    integer k;

    // ========================================================================
    // Environment
    // ========================================================================
    // Reset in the first cycle, free afterwards. Every input is free but
    // for one: an epoch starts only with room in the table, as the
    // scheduler's epoch step requires.
    reg started_q = 1'b0;

    always @(posedge clk) begin
        started_q <= 1'b1;
    end

    always @(*) begin
        if (!started_q) begin
            assume (!rst_n);
        end
        if (rst_n && started_q) begin
            assume (!epoch_start || epoch_room);
        end
    end

    // ========================================================================
    // Invariants for the induction
    // ========================================================================
    // Epochs counted from the last label: the current epoch, then the
    // pending starts from head to tail, then the newest, in order.
    wire [ 7:0] label_epoch = ahs_seq_time.u_chk.label_epoch;
    wire [ 8:0] gap = ahs_seq_time.u_chk.gap;
    wire [ 2:0] used = ahs_seq_time.u_epoch_fifo.used_q;
    wire [ 1:0] rd_ptr = ahs_seq_time.u_epoch_fifo.rd_ptr_q;
    wire [ 1:0] wr_ptr = ahs_seq_time.u_epoch_fifo.wr_ptr_q;
    wire [ 7:0] current_lead = ahs_seq_time.current_epoch_q - label_epoch;
    wire [ 7:0] newest_lead = ahs_seq_time.epoch_q - label_epoch;
    reg  [ 1:0] index;
    reg  [ 7:0] entry_lead;
    reg  [ 7:0] before_lead;

    always @(*) begin
        if (rst_n && started_q) begin
            assert (used <= DEPTH);
            assert (wr_ptr == rd_ptr + used[1:0]);
            if (!gap[8]) begin
                assert (newest_lead == gap[7:0]);
                assert (current_lead <= newest_lead);
                if (current_lead == 8'd0) begin
                    assert (ahs_seq_time.current_base_q == ahs_seq_time.u_chk.label_base);
                end
                before_lead = current_lead;
                for (k = 0; k < DEPTH; k = k + 1) begin
                    index      = rd_ptr + k[1:0];
                    entry_lead = ahs_seq_time.u_epoch_fifo.entry_q[index][37:30] - label_epoch;
                    if (k < used) begin
                        assert (entry_lead > before_lead);
                        assert (entry_lead <= newest_lead);
                        before_lead = entry_lead;
                    end
                end
            end
        end
    end

endmodule

bind ahs_seq_time ahs_seq_time_fv u_time_fv (
    .clk        (clk),
    .rst_n      (rst_n),
    .epoch_start(epoch_start),
    .epoch_room (epoch_room)
);
