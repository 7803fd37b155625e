// ============================================================================
// ahs_seq_read_chk.sv : read command and descriptor checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_seq_read_chk #(
    parameter BANKS = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire [       29:0] read_seq,
    input wire               ring_load,
    input wire               skip_commit,
    input wire               rd_cmd_valid,
    input wire [       29:0] rd_cmd_seq,
    input wire [  BANKS-1:0] rd_cmd_ready,
    input wire               desc_valid,
    input wire               desc_ready,
    input wire [       29:0] desc_seq,
    input wire [       29:0] desc_bucket,
    input wire [        7:0] desc_epoch,
    input wire [       31:0] desc_skipped,
    input wire [BANKS*7-1:0] desc_count,
    input wire               desc_lost
);

    wire         desc_fire = desc_valid && desc_ready;

    // ------------------------------------------------------------------------
    // Descriptor order and skip report
    // ------------------------------------------------------------------------
    logic        desc_any;
    logic [29:0] desc_last;
    logic        jumped;
    logic        skip_pending;
    logic        skip_in_desc;
    logic [29:0] desc_lead;
    logic        desc_next;
    logic        desc_after;

    assign desc_lead  = desc_seq - desc_last;
    assign desc_next  = !desc_any || jumped || (desc_lead == 30'd1);
    assign desc_after = !desc_any || (!desc_lead[29] && (desc_lead != 30'd0));

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            desc_any     <= 1'b0;
            desc_last    <= 30'd0;
            jumped       <= 1'b0;
            skip_pending <= 1'b0;
            skip_in_desc <= 1'b0;
        end else begin
            if (ring_load) begin
                jumped <= 1'b1;
            end else if (desc_fire) begin
                jumped <= 1'b0;
            end

            if (desc_fire) begin
                desc_any  <= 1'b1;
                desc_last <= desc_seq;
            end

            if (skip_commit) begin
                skip_pending <= 1'b1;
            end else if (rd_cmd_valid) begin
                skip_pending <= 1'b0;
            end

            if (rd_cmd_valid) begin
                skip_in_desc <= skip_pending;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    a_rd_ready :
    assert property (@(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> (&rd_cmd_ready))
    else $error("read command while a store is not ready");

    a_rd_is_p :
    assert property (@(posedge clk) disable iff (!rst_n) rd_cmd_valid |-> (rd_cmd_seq == read_seq))
    else $error("read command is not for bucket P");

    a_desc_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid && !desc_ready |=> desc_valid && $stable(
        desc_seq
    ) && $stable(
        desc_bucket
    ) && $stable(
        desc_epoch
    ) && $stable(
        desc_skipped
    ) && $stable(
        desc_count
    ) && $stable(
        desc_lost
    ))
    else $error("descriptor changed or withdrawn while waiting");

    a_desc_order :
    assert property (@(posedge clk) disable iff (!rst_n) desc_fire |-> desc_next && desc_after)
    else $error("descriptor sequence number does not follow the previous one");

    a_skip_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid && (desc_skipped != 32'd0) |-> skip_in_desc)
    else $error("skipped count without a skip");

`ifdef FORMAL
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!rd_cmd_valid || (&rd_cmd_ready));
            assert (!rd_cmd_valid || (rd_cmd_seq == read_seq));
            assert (!desc_fire || (desc_next && desc_after));
            assert (!desc_valid || (desc_skipped == 32'd0) || skip_in_desc);
        end
    end
`endif

endmodule

bind ahs_seq_read ahs_seq_read_chk #(
    .BANKS(BANKS)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_seq    (read_seq),
    .ring_load   (ring_load),
    .skip_commit (skip_commit),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_seq  (rd_cmd_seq),
    .rd_cmd_ready(rd_cmd_ready),
    .desc_valid  (desc_valid),
    .desc_ready  (desc_ready),
    .desc_seq    (desc_seq),
    .desc_bucket (desc_bucket),
    .desc_epoch  (desc_epoch),
    .desc_skipped(desc_skipped),
    .desc_count  (desc_count),
    .desc_lost   (desc_lost)
);
