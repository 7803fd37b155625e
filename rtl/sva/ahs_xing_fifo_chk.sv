// ============================================================================
// ahs_xing_fifo_chk.sv : crossing FIFO view after each reset round
// ============================================================================
module ahs_xing_fifo_chk #(
    parameter DEPTH = 64
) (
    input wire                   wr_clk,
    input wire                   wr_hold,
    input wire                   wr_clear,
    input wire                   wr_full,
    input wire [$clog2(DEPTH):0] wr_speculative_ptr,
    input wire [$clog2(DEPTH):0] wr_commit_ptr,
    input wire [$clog2(DEPTH):0] wr_published_ptr,
    input wire                   rd_clk,
    input wire                   rd_hold,
    input wire                   rd_clear,
    input wire                   rd_valid,
    input wire [$clog2(DEPTH):0] rd_wr_ptr,
    input wire [$clog2(DEPTH):0] rd_ptr
);

    localparam PTR_W = $clog2(DEPTH) + 1;

    // The pointers are defined once each half has been cleared, and the
    // reader is checked only while released.
    logic wr_known;
    logic rd_known;

    initial begin
        wr_known = 1'b0;
        rd_known = 1'b0;
    end

    always @(posedge wr_clk) begin
        if (wr_clear) begin
            wr_known <= 1'b1;
        end
    end

    always @(posedge rd_clk) begin
        if (rd_clear) begin
            rd_known <= 1'b1;
        end
    end

    wire [PTR_W-1:0] visible = rd_wr_ptr - rd_ptr;
    wire [PTR_W-1:0] published = wr_published_ptr - rd_ptr;
    wire [PTR_W-1:0] committed = wr_commit_ptr - rd_ptr;
    wire [PTR_W-1:0] written = wr_speculative_ptr - rd_ptr;
    wire             order_ok = (visible <= published) && (published <= committed) &&
        (committed <= written) && (written <= DEPTH);

    // verilog_format: off
    a_reader_sees_committed :
    assert property (@(posedge rd_clk) disable iff (!(wr_known && rd_known))
        !rd_hold |-> order_ok)
    else $error("reader released with %0d entries visible and %0d published", visible, published);

    a_no_write_held :
    assert property (@(posedge wr_clk) disable iff (!wr_known)
        wr_hold |-> wr_full)
    else $error("write side open while held");

    a_no_read_held :
    assert property (@(posedge rd_clk) disable iff (!rd_known)
        rd_hold |-> !rd_valid)
    else $error("read side valid while held");
    // verilog_format: on

endmodule

bind ahs_link_cdc ahs_xing_fifo_chk #(
    .DEPTH(DEPTH)
) u_xing_fifo_chk (
    .wr_clk            (wr_clk),
    .wr_hold           (wr_hold),
    .wr_clear          (wr_clear),
    .wr_full           (wr_full),
    .wr_speculative_ptr(wr_speculative_ptr),
    .wr_commit_ptr     (wr_commit_ptr),
    .wr_published_ptr  (wr_published_ptr),
    .rd_clk            (rd_clk),
    .rd_hold           (rd_hold),
    .rd_clear          (rd_clear),
    .rd_valid          (rd_valid),
    .rd_wr_ptr         (rd_wr_ptr),
    .rd_ptr            (rd_ptr)
);
