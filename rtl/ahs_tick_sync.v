// ============================================================================
// ahs_tick_sync.v : gray tick counter into the sort domain
// ============================================================================
module ahs_tick_sync (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        hold,
    input  wire        clear,
    input  wire [31:0] tick_gray,
    output wire [31:0] tick,
    output wire        tick_valid,
    output wire        tick_jump
);

    localparam TICK_W = 32;

    // ------------------------------------------------------------------------
    // Synchronizer
    // ------------------------------------------------------------------------
    // Crossing state, cleared by the handshake and never by a reset.
    wire [TICK_W-1:0] gray_sync;

    ahs_sync_bit #(
        .WIDTH(TICK_W)
    ) u_gray_sync (
        .clk  (clk),
        .rst_n(1'b1),
        .clear(clear),
        .d    (tick_gray),
        .q    (gray_sync)
    );

    // ------------------------------------------------------------------------
    // Gray to binary, prefix XOR in five levels
    // ------------------------------------------------------------------------
    wire [TICK_W-1:0] prefix_1 = gray_sync ^ (gray_sync >> 1);
    wire [TICK_W-1:0] prefix_2 = prefix_1 ^ (prefix_1 >> 2);
    wire [TICK_W-1:0] prefix_4 = prefix_2 ^ (prefix_2 >> 4);
    wire [TICK_W-1:0] prefix_8 = prefix_4 ^ (prefix_4 >> 8);
    wire [TICK_W-1:0] gray_bin = prefix_8 ^ (prefix_8 >> 16);

    // ------------------------------------------------------------------------
    // Sample pipeline
    // ------------------------------------------------------------------------
    // Stage A holds the converted sample, stage B the previous sample and
    // its successor, stage C the checked sample. A sample is live when it
    // was taken with the crossing released.
    reg  [TICK_W-1:0] sample_a;
    reg  [TICK_W-1:0] sample_b;
    reg  [TICK_W-1:0] successor_b;
    reg  [TICK_W-1:0] sample_c;
    reg               live_a;
    reg               live_b;
    reg               live_c;
    reg               step_ok_c;

    reg  [TICK_W-1:0] tick_q;
    reg               tick_valid_q;
    reg               tick_jump_q;

    wire              same_b = (sample_a == sample_b);
    wire              next_b = (sample_a == successor_b);

    always @(posedge clk) begin
        sample_a    <= gray_bin;
        sample_b    <= sample_a;
        successor_b <= sample_a + {{(TICK_W - 1) {1'b0}}, 1'b1};
        sample_c    <= sample_a;
        step_ok_c   <= same_b | next_b;
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            live_a <= 1'b0;
            live_b <= 1'b0;
            live_c <= 1'b0;
        end else begin
            live_a <= ~hold;
            live_b <= live_a & ~hold;
            live_c <= live_a & live_b & ~hold;
        end
    end

    // ------------------------------------------------------------------------
    // Acceptance
    // ------------------------------------------------------------------------
    // A new value is adopted only when it equals the previous sample or its
    // successor. The first value after a hold must pass the same test, which
    // filters a sample taken while the source left its clear. A change that
    // fails the test pulses tick_jump while the tick is valid, and the tick
    // follows the new value once it has been sampled twice.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tick_q       <= {TICK_W{1'b0}};
            tick_valid_q <= 1'b0;
            tick_jump_q  <= 1'b0;
        end else begin
            tick_jump_q <= 1'b0;
            if (hold) begin
                tick_valid_q <= 1'b0;
            end else if (live_c) begin
                if (step_ok_c) begin
                    tick_q       <= sample_c;
                    tick_valid_q <= 1'b1;
                end else begin
                    tick_jump_q <= tick_valid_q;
                end
            end
        end
    end

    assign tick       = tick_q;
    assign tick_valid = tick_valid_q & ~hold;
    assign tick_jump  = tick_jump_q;

endmodule
