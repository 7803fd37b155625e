// ============================================================================
// ahs_tf_popcount.v : balanced adder tree bit count
// ============================================================================
module ahs_tf_popcount #(
    parameter N = 32
) (
    input  wire [      N-1:0] bits,
    output wire [$clog2(N):0] count
);

    // verilog_format: off
    localparam LEVELS  = $clog2(N);
    localparam COUNT_W = LEVELS + 1;
    localparam LEAVES  = 1 << LEVELS;
    localparam NODES   = 2 * LEAVES - 1;
    // verilog_format: on

    genvar node;

    // Heap order: node k adds nodes 2k + 1 and 2k + 2, and the leaves are
    // the last LEAVES nodes
    wire [COUNT_W-1:0] sum[0:NODES-1];

    generate
        for (node = 0; node < NODES; node = node + 1) begin : g_node
            if (node < LEAVES - 1) begin : g_add
                assign sum[node] = sum[2*node+1] + sum[2*node+2];
            end else if (node - (LEAVES - 1) < N) begin : g_bit
                assign sum[node] = {{(COUNT_W - 1) {1'b0}}, bits[node-(LEAVES-1)]};
            end else begin : g_pad
                assign sum[node] = {COUNT_W{1'b0}};
            end
        end
    endgenerate

    assign count = sum[0];

endmodule
