// ============================================================================
// ahs_link_rx_cov.sv : lock loss cover points
// ============================================================================
module ahs_link_rx_cov (
    input wire clk,
    input wire rst_n,
    input wire symbol_error,
    input wire first_error,
    input wire frame_byte,
    input wire symbol_run_lost,
    input wire lock_lost
);

    // The first error byte already ends the frame, so a loss of lock in the
    // middle of a frame is a symbol-error run that began inside one.
    logic run_in_frame;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            run_in_frame <= 1'b0;
        end else if (symbol_error && first_error) begin
            run_in_frame <= frame_byte;
        end
    end

    wire began_in_frame = first_error ? frame_byte : run_in_frame;

    // verilog_format: off
    c_unlock_mid_frame :
    cover property (@(posedge clk) disable iff (!rst_n) symbol_run_lost && began_in_frame);

    c_unlock_bad_frames :
    cover property (@(posedge clk) disable iff (!rst_n) lock_lost && !symbol_run_lost);
    // verilog_format: on

endmodule

bind ahs_link_rx ahs_link_rx_cov u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .symbol_error   (symbol_error),
    .first_error    (symbol_run_q == {SYMBOL_RUN_W{1'b0}}),
    .frame_byte     (frame_byte),
    .symbol_run_lost(symbol_run_lost),
    .lock_lost      (lock_lost)
);
