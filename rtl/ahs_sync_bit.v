// ============================================================================
// ahs_sync_bit.v : two-flop synchronizer
// ============================================================================
module ahs_sync_bit #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

    // Synchronizer flops. Every bit is synchronized on its own, so a
    // multi-bit input must be gray coded or a set of independent levels.
    reg [WIDTH-1:0] meta_q;
    reg [WIDTH-1:0] sync_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            meta_q <= {WIDTH{1'b0}};
            sync_q <= {WIDTH{1'b0}};
        end else if (clear) begin
            meta_q <= {WIDTH{1'b0}};
            sync_q <= {WIDTH{1'b0}};
        end else begin
            meta_q <= d;
            sync_q <= meta_q;
        end
    end

    assign q = sync_q;

endmodule
