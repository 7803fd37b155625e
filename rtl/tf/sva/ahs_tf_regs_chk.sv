// ============================================================================
// ahs_tf_regs_chk.sv : APB slave, settings and counter checks
// ============================================================================
// The assertions sample rst_n in disable iff while the unit resets on it
// asynchronously; both uses are intended.
/* verilator lint_off SYNCASYNCNET */
module ahs_tf_regs_chk #(
    parameter LINKS    = 12,
    parameter COUNTERS = 21
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   apb_psel,
    input wire                   apb_penable,
    input wire                   apb_pwrite,
    input wire [           11:2] apb_paddr,
    input wire                   apb_pready,
    input wire                   apb_pslverr,
    input wire [           31:0] apb_prdata,
    input wire                   cfg_enable,
    input wire [            1:0] cfg_wt,
    input wire [            3:0] cfg_cand_max,
    input wire [           15:0] cfg_ratio_phi,
    input wire [           15:0] cfg_ratio_z,
    input wire                   geo_wr_en,
    input wire                   status_idle,
    input wire [   COUNTERS-1:0] clear_q,
    input wire [COUNTERS*32-1:0] count_q
);

    wire setup_phase = rst_n && apb_psel && !apb_penable;
    wire access_phase = apb_psel && apb_penable;
    wire geometry_addr = (apb_paddr[11:9] == 3'b010);
    wire geometry_mapped = geometry_addr && (apb_paddr[8:5] < LINKS);
    wire ratio_addr = (apb_paddr[11:3] == 9'h007);

    // ------------------------------------------------------------------------
    // APB responses
    // ------------------------------------------------------------------------
    // From the second edge of a reset, because a simulation that starts
    // with the reset already low has no edge to clear the flops at once.
    a_pready_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_pready)
    else $error("PREADY while in reset");

    a_pready_access :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> access_phase)
    else $error("PREADY outside the access phase");

    a_pslverr_ready :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
    else $error("PSLVERR without PREADY");

    a_pready_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready)
    else $error("PREADY held past the end of a transfer");

    a_write_no_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && apb_pwrite ##1 access_phase |-> apb_pready)
    else $error("write not answered in the first access cycle");

    a_read_one_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && !apb_pwrite ##1 access_phase |-> !apb_pready ##1 apb_pready)
    else $error("read not answered in the second access cycle");

    a_error_read_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        apb_pready && apb_pslverr |-> (apb_prdata == 32'd0))
    else $error("failed access returned data");

    a_geometry_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && geometry_addr && !geometry_mapped ##1 access_phase |-> ##[0:1] apb_pready && apb_pslverr)
    else $error("geometry entry beyond LINKS answered OKAY");

    // ------------------------------------------------------------------------
    // Geometry writes
    // ------------------------------------------------------------------------
    a_geometry_write_idle :
    assert property (@(posedge clk) disable iff (!rst_n) geo_wr_en |-> $past(
        status_idle
    ) && !cfg_enable)
    else $error("geometry written while the block is not idle");

    a_geometry_write_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && apb_pwrite && geometry_addr && !status_idle ##1 access_phase |->
            apb_pslverr && !geo_wr_en)
    else $error("geometry write while busy not refused");

    // The ratios follow the write rule of the geometry
    a_ratio_write_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        setup_phase && apb_pwrite && ratio_addr && !status_idle ##1 access_phase |-> apb_pslverr)
    else $error("ratio write while busy not refused");

    a_ratio_write_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && ((cfg_ratio_phi != $past(
        cfg_ratio_phi
    )) || (cfg_ratio_z != $past(
        cfg_ratio_z
    ))) |-> $past(
        status_idle, 2
    ) && !cfg_enable)
    else $error("ratio changed while the block is not idle");

    // ------------------------------------------------------------------------
    // Settings and counters
    // ------------------------------------------------------------------------
    a_wt_clamped :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_wt <= 2'd2)
    else $error("time window above 2");

    a_cand_clamped :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_cand_max != 4'd0)
    else $error("candidate cap of zero");

    genvar counter;
    generate
        for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
            a_counter_monotonic :
            assert property (@(posedge clk) disable iff (!rst_n) !$past(
                clear_q[counter]
            ) && $past(
                rst_n
            ) |-> count_q[counter*32+:32] >= $past(
                count_q[counter*32+:32]
            ))
            else $error("counter %0d went down without a clear", counter);
        end
    endgenerate

endmodule

bind ahs_tf_regs ahs_tf_regs_chk #(
    .LINKS   (LINKS),
    .COUNTERS(COUNTERS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_paddr    (apb_paddr[11:2]),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .apb_prdata   (apb_prdata),
    .cfg_enable   (cfg_enable),
    .cfg_wt       (cfg_wt),
    .cfg_cand_max (cfg_cand_max),
    .cfg_ratio_phi(cfg_ratio_phi),
    .cfg_ratio_z  (cfg_ratio_z),
    .geo_wr_en    (geo_wr_en),
    .status_idle  (status_idle),
    .clear_q      (clear_q),
    .count_q      (count_q)
);
