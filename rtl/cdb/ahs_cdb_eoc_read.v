// ============================================================================
// ahs_cdb_eoc_read.v : EoC round-robin read and hit classification
// ============================================================================
module ahs_cdb_eoc_read #(
    parameter PAIRS = 128
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // EoC read port
    input  wire [                            PAIRS-1:0] eoc_pending,
    output wire                                         eoc_read,
    output wire [((PAIRS > 1) ? $clog2(PAIRS) : 1)-1:0] eoc_addr,
    input  wire                                         eoc_rvalid,
    input  wire [                                 31:0] eoc_rhit,
    input  wire                                         eoc_repoch,
    // settings
    input  wire                                         cfg_enable,
    input  wire [                            PAIRS-1:0] cfg_pair_enable,
    input  wire [                                 10:0] cfg_age_limit,
    // time
    input  wire [                                 10:0] tick,
    input  wire                                         epoch,
    input  wire [                                 16:0] now,
    // buffer write
    input  wire                                         buf_full,
    output wire                                         wr_valid,
    output wire [                                 31:0] wr_hit,
    output wire [                                 16:0] wr_birth,
    // events
    output wire                                         ev_read,
    output wire                                         ev_empty,
    output wire                                         ev_disabled,
    output wire                                         ev_masked,
    output wire                                         ev_old_epoch,
    output wire                                         ev_late,
    output wire                                         ev_overflow,
    output wire                                         busy
);

    assign eoc_read     = 1'b0;
    assign eoc_addr     = {((PAIRS > 1) ? $clog2(PAIRS) : 1) {1'b0}};
    assign wr_valid     = 1'b0;
    assign wr_hit       = 32'd0;
    assign wr_birth     = 17'd0;
    assign ev_read      = 1'b0;
    assign ev_empty     = 1'b0;
    assign ev_disabled  = 1'b0;
    assign ev_masked    = 1'b0;
    assign ev_old_epoch = 1'b0;
    assign ev_late      = 1'b0;
    assign ev_overflow  = 1'b0;
    assign busy         = 1'b0;

    // Inputs are read once the body is in
    wire unused_inputs = &{
        1'b0,
        clk,
        rst_n,
        eoc_pending,
        eoc_rvalid,
        eoc_rhit,
        eoc_repoch,
        cfg_enable,
        cfg_pair_enable,
        cfg_age_limit,
        tick,
        epoch,
        now,
        buf_full
    };

endmodule
