// ============================================================================
// ahs_tf_mul.v : two-stage multiply-add of the fit
// ============================================================================
module ahs_tf_mul #(
    parameter A_W      = 18,
    parameter B_W      = 18,
    parameter P_W      = A_W + B_W,
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0,
    parameter SUBTRACT = 0
) (
    input  wire           clk,
    input  wire [A_W-1:0] mul_a,
    input  wire [B_W-1:0] mul_b,
    input  wire [P_W-1:0] mul_c,
    output reg  [P_W-1:0] mul_p
);

    // mul_p is mul_c + mul_a x mul_b, or mul_c - mul_a x mul_b, modulo 2^P_W,
    // two clocks after the operands. The first stage reduces the partial
    // products and mul_c to a sum and a carry word in a carry-save tree, and
    // the second adds the two. Every step is exact modulo 2^P_W, so signed
    // operands need only sign extension and the negated top row of mul_b.

    // ------------------------------------------------------------------------
    // Tree size
    // ------------------------------------------------------------------------
    function integer rows_after;
        input integer rows;
        begin
            rows_after = 2 * (rows / 3) + rows % 3;
        end
    endfunction

    function integer rows_at;
        input integer level;
        integer step;
        begin
            rows_at = B_W;
            for (step = 0; step < level; step = step + 1) begin
                rows_at = rows_after(rows_at);
            end
        end
    endfunction

    function integer tree_levels;
        input integer rows;
        integer step;
        integer left;
        begin
            tree_levels = 0;
            left        = rows;
            for (step = 0; step < B_W; step = step + 1) begin
                if (left > 2) begin
                    left        = rows_after(left);
                    tree_levels = tree_levels + 1;
                end
            end
        end
    endfunction

    // verilog_format: off
    localparam LEVELS = tree_levels(B_W);
    localparam ROWS   = (B_W > 2) ? B_W : 2;
    localparam TREE_W = ROWS * P_W;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Stage 1: partial products, carry-save tree and addend
    // ------------------------------------------------------------------------
    wire [   P_W-1:0] a_wide = {{(P_W - A_W) {(A_SIGNED != 0) && mul_a[A_W-1]}}, mul_a};
    wire [TREE_W-1:0] tree                                                              [0:LEVELS];
    reg  [   P_W-1:0] sum_q;
    reg  [   P_W-1:0] carry_q;
    reg               carry_in_q;
    wire              negated = (B_SIGNED != 0) && mul_b[B_W-1];

    genvar row;
    genvar level;
    genvar group;

    // The top row of a signed mul_b weighs -2^(B_W-1), so it is complemented
    // and the missing one is added in the second stage.
    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            if (row >= B_W) begin : g_empty
                assign tree[0][row*P_W+:P_W] = {P_W{1'b0}};
            end else if ((B_SIGNED != 0) && (row == B_W - 1)) begin : g_negative
                assign tree[0][row*P_W+:P_W] = mul_b[row] ? ~(a_wide << row) : {P_W{1'b0}};
            end else begin : g_positive
                assign tree[0][row*P_W+:P_W] = mul_b[row] ? (a_wide << row) : {P_W{1'b0}};
            end
        end

        for (level = 0; level < LEVELS; level = level + 1) begin : g_level
            localparam IN = rows_at(level);
            localparam GROUPS = IN / 3;
            localparam OUT = rows_after(IN);

            for (group = 0; group < GROUPS; group = group + 1) begin : g_group
                wire [P_W-1:0] x = tree[level][(3*group)*P_W+:P_W];
                wire [P_W-1:0] y = tree[level][(3*group+1)*P_W+:P_W];
                wire [P_W-1:0] z = tree[level][(3*group+2)*P_W+:P_W];
                wire [P_W-2:0] majority = (x[P_W-2:0] & y[P_W-2:0]) | (x[P_W-2:0] & z[P_W-2:0])
                    | (y[P_W-2:0] & z[P_W-2:0]);

                assign tree[level+1][(2*group)*P_W+:P_W]   = x ^ y ^ z;
                assign tree[level+1][(2*group+1)*P_W+:P_W] = {majority, 1'b0};
            end

            for (row = 3 * GROUPS; row < IN; row = row + 1) begin : g_pass
                assign tree[level+1][(row-GROUPS)*P_W+:P_W] = tree[level][row*P_W+:P_W];
            end

            for (row = OUT; row < ROWS; row = row + 1) begin : g_clear
                assign tree[level+1][row*P_W+:P_W] = {P_W{1'b0}};
            end
        end
    endgenerate

    // A subtraction adds the complements of both words and 2, less the one
    // that a negated row still owes. Bit 0 of the merged carry word is free
    // and takes one of those ones, and the carry in takes the other.
    wire [P_W-1:0] tree_sum = tree[LEVELS][0+:P_W];
    wire [P_W-1:0] tree_carry = tree[LEVELS][P_W+:P_W];
    wire [P_W-1:0] term_sum = (SUBTRACT != 0) ? ~tree_sum : tree_sum;
    wire [P_W-1:0] term_carry = (SUBTRACT != 0) ? ~tree_carry : tree_carry;
    wire [P_W-2:0] merge_majority = (mul_c[P_W-2:0] & term_sum[P_W-2:0])
        | (mul_c[P_W-2:0] & term_carry[P_W-2:0]) | (term_sum[P_W-2:0] & term_carry[P_W-2:0]);

    always @(posedge clk) begin
        sum_q      <= mul_c ^ term_sum ^ term_carry;
        carry_q    <= {merge_majority, (SUBTRACT != 0) || negated};
        carry_in_q <= (SUBTRACT != 0) && !negated;
    end

    // ------------------------------------------------------------------------
    // Stage 2: carry-propagate sum
    // ------------------------------------------------------------------------
    wire [P_W-1:0] total;

    ahs_tf_add #(
        .WIDTH(P_W)
    ) u_add (
        .add_a  (sum_q),
        .add_b  (carry_q),
        .add_cin(carry_in_q),
        .add_sum(total)
    );

    always @(posedge clk) begin
        mul_p <= total;
    end

endmodule
