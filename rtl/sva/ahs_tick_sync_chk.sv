// ============================================================================
// ahs_tick_sync_chk.sv : synchronized tick acceptance checks
// ============================================================================
module ahs_tick_sync_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        hold,
    input wire [31:0] tick,
    input wire        tick_valid,
    input wire        tick_jump
);

    logic [31:0] tick_prev;

    always @(posedge clk) begin
        tick_prev <= tick;
    end

    wire [31:0] tick_step = tick - tick_prev;

    // Properties keep their layout, because the formatter splits calls such as
    // $past and $stable across lines.
    // verilog_format: off
    a_invalid_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold |-> !tick_valid)
    else $error("tick valid while the crossing holds");

    a_jump_when_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick_jump |-> $past(tick_valid))
    else $error("tick jump reported without a valid tick");

    a_tick_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick_valid && $past(tick_valid) && !$past(tick_jump) |-> tick_step <= 32'd1)
    else $error("tick moved by more than one without a jump");
    // verilog_format: on

endmodule

bind ahs_tick_sync ahs_tick_sync_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .hold      (hold),
    .tick      (tick),
    .tick_valid(tick_valid),
    .tick_jump (tick_jump)
);
