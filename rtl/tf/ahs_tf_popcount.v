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
    // verilog_format: on

    genvar level;
    genvar node;

    generate
        for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
            wire [(LEAVES>>level)*COUNT_W-1:0] sum;

            if (level == 0) begin : g_leaf
                for (node = 0; node < LEAVES; node = node + 1) begin : g_node
                    if (node < N) begin : g_bit
                        assign sum[COUNT_W*node+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, bits[node]};
                    end else begin : g_pad
                        assign sum[COUNT_W*node+:COUNT_W] = {COUNT_W{1'b0}};
                    end
                end
            end else begin : g_add
                for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
                    assign sum[COUNT_W*node+:COUNT_W] = g_level[level-1].sum[COUNT_W*(2*node)+:COUNT_W]
                        + g_level[level-1].sum[COUNT_W*(2*node+1)+:COUNT_W];
                end
            end
        end
    endgenerate

    assign count = g_level[LEVELS].sum;

endmodule
