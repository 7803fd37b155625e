// ============================================================================
// ahs_store_fill_chk.sv : bucket fill counters in_range their slots
// ============================================================================
// The assertion samples rst_n in disable iff while the store resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_store_fill_chk #(
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [$clog2(SLOTS):0] fill_q[BUCKETS]
);

    logic [BUCKETS-1:0] in_range;

    always_comb begin
        for (int index = 0; index < BUCKETS; index++) begin
            in_range[index] = (fill_q[index] <= SLOTS);
        end
    end

    // verilog_format: off
    a_fill_within_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
        &in_range)
    else $error("fill counter above %0d slots", SLOTS);
    // verilog_format: on

endmodule

bind ahs_bucket_store ahs_store_fill_chk #(
    .BUCKETS(BUCKETS),
    .SLOTS  (SLOTS)
) u_fill_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .fill_q(fill_q)
);
