// ============================================================================
// ahs_epoch_fifo.v : pending epoch starts for slice headers
// ============================================================================
module ahs_epoch_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 38
) (
    input wire clk,
    input wire rst_n,

    input wire             push,
    input wire             replace,
    input wire [WIDTH-1:0] data_in,
    input wire             pop,

    output wire [WIDTH-1:0] head,
    output wire [WIDTH-1:0] tail,
    output wire             empty,
    output wire             full
);

    localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam USED_W = PTR_W + 1;
    localparam [USED_W-1:0] USED_FULL = DEPTH;
    localparam integer PTR_LAST_I = DEPTH - 1;
    localparam [PTR_W-1:0] PTR_LAST = PTR_LAST_I[PTR_W-1:0];

    reg  [ WIDTH-1:0] entry_q  [0:DEPTH-1];
    reg  [ PTR_W-1:0] rd_ptr_q;
    reg  [ PTR_W-1:0] wr_ptr_q;
    reg  [USED_W-1:0] used_q;

    wire [ PTR_W-1:0] tail_ptr;
    wire              do_push;
    wire              do_pop;

    assign tail_ptr = (wr_ptr_q == {PTR_W{1'b0}}) ? PTR_LAST : wr_ptr_q - 1'b1;
    assign empty    = (used_q == {USED_W{1'b0}});
    assign full     = (used_q == USED_FULL);
    assign do_push  = push && !full;
    assign do_pop   = pop && !empty;
    assign head     = entry_q[rd_ptr_q];
    assign tail     = entry_q[tail_ptr];

    // ------------------------------------------------------------------------
    // Pointers
    // ------------------------------------------------------------------------
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_ptr_q <= {PTR_W{1'b0}};
            wr_ptr_q <= {PTR_W{1'b0}};
            used_q   <= {USED_W{1'b0}};
        end else begin
            if (do_push) begin
                wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
            end

            if (do_pop) begin
                rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
            end

            if (do_push && !do_pop) begin
                used_q <= used_q + 1'b1;
            end else if (do_pop && !do_push) begin
                used_q <= used_q - 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Storage
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (do_push) begin
            entry_q[wr_ptr_q] <= data_in;
        end else if (replace && !empty) begin
            entry_q[tail_ptr] <= data_in;
        end
    end

endmodule
