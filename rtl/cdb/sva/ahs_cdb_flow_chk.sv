// ============================================================================
// ahs_cdb_flow_chk.sv : every hit read ends in exactly one outcome
// ============================================================================
// The assertions sample rst_n in disable iff while the block resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_cdb_flow_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        wr_valid,
    input wire [12:0] buf_level,
    input wire [ 5:0] out_level,
    input wire        ev_read,
    input wire        ev_disabled,
    input wire        ev_masked,
    input wire        ev_old_epoch,
    input wire        ev_late,
    input wire        ev_overflow,
    input wire        ev_discard,
    input wire [ 1:0] ev_expired,
    input wire        ev_flush,
    input wire [12:0] flush_count,
    input wire        ev_out_flush,
    input wire [ 5:0] out_flush_count,
    input wire        ev_sent
);

    // ------------------------------------------------------------------------
    // Hits read less hits ended, against the hits held
    // ------------------------------------------------------------------------
    // Every event flop shows its outcome in the clock after it, in the same
    // clock in which the hit has left the level that held it, so the two
    // sides agree in every clock.
    longint read_total;
    longint ended_total;
    longint ended_now;
    longint held_now;

    always @(*) begin
        ended_now = longint'(ev_disabled) + longint'(ev_masked) + longint'(ev_old_epoch) +
            longint'(ev_late) + longint'(ev_overflow) + longint'(ev_discard) + longint'(ev_expired) +
            longint'(ev_sent) + (ev_flush ? longint'(flush_count) : 0) +
            (ev_out_flush ? longint'(out_flush_count) : 0);
        held_now = longint'(wr_valid) + longint'(buf_level) + longint'(out_level);
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            read_total  <= 0;
            ended_total <= 0;
        end else begin
            read_total  <= read_total + longint'(ev_read);
            ended_total <= ended_total + ended_now;
        end
    end

    a_hits_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_total + longint'(ev_read)) - (ended_total + ended_now) == held_now)
    else
        $error(
            "hits read %0d, ended %0d, held %0d",
            read_total + longint'(ev_read),
            ended_total + ended_now,
            held_now
        );

endmodule

bind ahs_cdb_top ahs_cdb_flow_chk u_flow_chk (
    .clk            (clk),
    .rst_n          (block_rst_n),
    .wr_valid       (wr_valid),
    .buf_level      (buf_level),
    .out_level      (u_framer.level_q),
    .ev_read        (ev_read),
    .ev_disabled    (ev_disabled),
    .ev_masked      (ev_masked),
    .ev_old_epoch   (ev_old_epoch),
    .ev_late        (ev_late),
    .ev_overflow    (ev_overflow),
    .ev_discard     (ev_discard),
    .ev_expired     (ev_expired),
    .ev_flush       (ev_flush),
    .flush_count    (flush_count),
    .ev_out_flush   (ev_out_flush),
    .out_flush_count(out_flush_count),
    .ev_sent        (ev_sent)
);
