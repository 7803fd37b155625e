// ============================================================================
// ahs_cdb_eoc_read_cov.sv : EoC reader cover points
// ============================================================================
module ahs_cdb_eoc_read_cov #(
    parameter PAIRS  = 128,
    parameter PAIR_W = 7
) (
    input wire              clk,
    input wire              rst_n,
    input wire              eoc_read,
    input wire [PAIR_W-1:0] eoc_addr,
    input wire              back_valid,
    input wire [      10:0] age,
    input wire [      10:0] back_ts,
    input wire [      10:0] tick,
    input wire [      10:0] cfg_age_limit,
    input wire              cfg_enable,
    input wire              keep,
    input wire              wr_valid,
    input wire              ev_empty,
    input wire              ev_disabled,
    input wire              ev_masked,
    input wire              ev_old_epoch,
    input wire              ev_late,
    input wire              ev_overflow
);

    // verilog_format: off
    localparam integer      PAIRS_I   = PAIRS;
    localparam [PAIR_W-1:0] LAST_PAIR = PAIRS_I[PAIR_W-1:0] - 1'b1;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Outcomes
    // ------------------------------------------------------------------------
    c_kept :
    cover property (@(posedge clk) disable iff (!rst_n) wr_valid);

    c_empty_read :
    cover property (@(posedge clk) disable iff (!rst_n) ev_empty);

    c_disabled :
    cover property (@(posedge clk) disable iff (!rst_n) ev_disabled);

    c_masked :
    cover property (@(posedge clk) disable iff (!rst_n) ev_masked);

    c_old_epoch :
    cover property (@(posedge clk) disable iff (!rst_n) ev_old_epoch);

    c_late :
    cover property (@(posedge clk) disable iff (!rst_n) ev_late);

    c_overflow :
    cover property (@(posedge clk) disable iff (!rst_n) ev_overflow);

    // ------------------------------------------------------------------------
    // Read order and rate
    // ------------------------------------------------------------------------
    c_read_every_clock :
    cover property (@(posedge clk) disable iff (!rst_n) eoc_read [* 8]);

    c_pointer_wraps :
    cover property (@(posedge clk) disable iff (!rst_n)
        eoc_read && eoc_addr == LAST_PAIR ##1 !eoc_read [* 0: 2] ##1 eoc_read && eoc_addr == '0);

    c_read_after_mask :
    cover property (@(posedge clk) disable iff (!rst_n) eoc_read ##3 eoc_read && eoc_addr == $past(
        eoc_addr, 3
    ));

    // ------------------------------------------------------------------------
    // Age at the edges
    // ------------------------------------------------------------------------
    c_age_at_limit_kept :
    cover property (@(posedge clk) disable iff (!rst_n) keep && age == cfg_age_limit);

    c_age_over_limit :
    cover property (@(posedge clk) disable iff (!rst_n)
        back_valid && cfg_enable && age == cfg_age_limit + 11'd1);

    c_kept_across_wrap :
    cover property (@(posedge clk) disable iff (!rst_n) keep && back_ts > tick);

endmodule

bind ahs_cdb_eoc_read ahs_cdb_eoc_read_cov #(
    .PAIRS (PAIRS),
    .PAIR_W(PAIR_W)
) u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .eoc_read     (eoc_read),
    .eoc_addr     (eoc_addr),
    .back_valid   (back_valid_q),
    .age          (age),
    .back_ts      (back_ts),
    .tick         (tick),
    .cfg_age_limit(cfg_age_limit),
    .cfg_enable   (cfg_enable),
    .keep         (keep),
    .wr_valid     (wr_valid),
    .ev_empty     (ev_empty),
    .ev_disabled  (ev_disabled),
    .ev_masked    (ev_masked),
    .ev_old_epoch (ev_old_epoch),
    .ev_late      (ev_late),
    .ev_overflow  (ev_overflow)
);
