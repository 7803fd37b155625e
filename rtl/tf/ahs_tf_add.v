// ============================================================================
// ahs_tf_add.v : parallel-prefix adder of the fit
// ============================================================================
module ahs_tf_add #(
    parameter WIDTH = 36
) (
    input  wire [WIDTH-1:0] add_a,
    input  wire [WIDTH-1:0] add_b,
    input  wire             add_cin,
    output wire [WIDTH-1:0] add_sum
);

    // Kogge-Stone carry tree, so the sum settles in log2(WIDTH) levels
    // rather than along a ripple chain.
    localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

    wire [WIDTH-1:0] propagate = add_a ^ add_b;
    wire [WIDTH-1:0] tree_generate[0:LEVELS];
    wire [WIDTH-1:0] tree_propagate[0:LEVELS];

    // The carry in joins the generate term of bit 0.
    assign tree_generate[0]  = (add_a & add_b) | {{(WIDTH - 1) {1'b0}}, propagate[0] & add_cin};
    assign tree_propagate[0] = propagate;

    genvar level;
    genvar position;

    generate
        for (level = 0; level < LEVELS; level = level + 1) begin : g_level
            for (position = 0; position < WIDTH; position = position + 1) begin : g_position
                if (position >= (1 << level)) begin : g_merge
                    assign tree_generate[level+1][position] = tree_generate[level][position]
                        | (tree_propagate[level][position] & tree_generate[level][position-(1<<level)]);
                    assign tree_propagate[level+1][position] = tree_propagate[level][position]
                        & tree_propagate[level][position-(1<<level)];
                end else begin : g_pass
                    assign tree_generate[level+1][position]  = tree_generate[level][position];
                    assign tree_propagate[level+1][position] = tree_propagate[level][position];
                end
            end
        end
    endgenerate

    assign add_sum = propagate ^ {tree_generate[LEVELS][WIDTH-2:0], add_cin};

endmodule
