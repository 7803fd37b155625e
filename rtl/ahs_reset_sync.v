// ============================================================================
// ahs_reset_sync.v : asynchronous assert, synchronous release
// ============================================================================
module ahs_reset_sync (
    input  wire clk,
    input  wire rst_raw_n,
    output wire rst_n
);

    // Synchronizer flops. The first stage may go metastable on release,
    // so the domain leaves reset two or three edges after the pin.
    reg meta_q;
    reg sync_q;

    always @(posedge clk or negedge rst_raw_n) begin
        if (!rst_raw_n) begin
            meta_q <= 1'b0;
            sync_q <= 1'b0;
        end else begin
            meta_q <= 1'b1;
            sync_q <= meta_q;
        end
    end

    assign rst_n = sync_q;

endmodule
