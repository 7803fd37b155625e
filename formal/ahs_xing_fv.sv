// ============================================================================
// ahs_xing_fv.sv : crossing handshake and FIFO reset properties
// ============================================================================
module ahs_xing_fv #(
    parameter DEPTH = 4,
    parameter WIDTH = 2
) (
    input  wire             link_clk,
    input  wire             sort_clk,
    input  wire             link_rst_raw_n,
    input  wire             sort_rst_raw_n,
    input  wire             wr_push,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             wr_commit,
    input  wire             wr_rollback,
    input  wire             rd_ready,
    input  wire             check,
    input  wire             both_done,
    output wire             link_clear,
    output wire             sort_clear,
    output wire             link_hold,
    output wire             sort_hold,
    output wire             link_accept,
    output wire             sort_accept
);

    localparam PTR_W = $clog2(DEPTH) + 1;

    // ------------------------------------------------------------------------
    // Handshake and FIFO
    // ------------------------------------------------------------------------
    wire             wr_full;
    wire             rd_valid;
    wire [WIDTH-1:0] rd_data;

    ahs_xing_ctrl u_xing (
        .link_clk            (link_clk),
        .link_rst_raw_n      (link_rst_raw_n),
        .sort_clk            (sort_clk),
        .sort_rst_raw_n      (sort_rst_raw_n),
        .link_hold           (link_hold),
        .link_clear          (link_clear),
        .sort_hold           (sort_hold),
        .sort_clear          (sort_clear),
        .link_sees_sort_reset(),
        .sort_sees_link_reset()
    );

    ahs_link_cdc #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_cdc (
        .wr_clk     (link_clk),
        .wr_hold    (link_hold),
        .wr_clear   (link_clear),
        .wr_push    (wr_push),
        .wr_data    (wr_data),
        .wr_commit  (wr_commit),
        .wr_rollback(wr_rollback),
        .wr_full    (wr_full),
        .rd_clk     (sort_clk),
        .rd_hold    (sort_hold),
        .rd_clear   (sort_clear),
        .rd_valid   (rd_valid),
        .rd_data    (rd_data),
        .rd_ready   (rd_ready)
    );

    // ------------------------------------------------------------------------
    // Pointer distances from the reader
    // ------------------------------------------------------------------------
    wire [PTR_W-1:0] visible = u_cdc.rd_wr_ptr - u_cdc.rd_ptr;
    wire [PTR_W-1:0] published = u_cdc.wr_published_ptr - u_cdc.rd_ptr;
    wire [PTR_W-1:0] committed = u_cdc.wr_commit_ptr - u_cdc.rd_ptr;
    wire [PTR_W-1:0] written = u_cdc.wr_speculative_ptr - u_cdc.rd_ptr;

    // ------------------------------------------------------------------------
    // Transfers and pointer order
    // ------------------------------------------------------------------------
    // Clock edges are seen one solver step late, so the edge checks sit in
    // the environment, which keeps the values of the step before.
    assign link_accept = wr_push && !wr_full;
    assign sort_accept = rd_valid && rd_ready;

    // Once released, the reader sees only entries committed since the
    // clear, and the writer never passes the reader.
    always @(*) begin
        if (check && both_done && !sort_hold) begin
            assert (visible <= published);
            assert (published <= committed);
            assert (committed <= written);
            assert (written <= DEPTH);
        end
    end

endmodule
