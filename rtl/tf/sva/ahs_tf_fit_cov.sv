// ============================================================================
// ahs_tf_fit_cov.sv : cut cover points
// ============================================================================
module ahs_tf_fit_cov (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] reject,
    input wire       track,
    input wire [1:0] charge
);

    `include "ahs_tf_defs.vh"

    // The reject events leave one clock after the cut stage
    logic [1:0] charge_q;

    always_ff @(posedge clk) charge_q <= charge;

    // verilog_format: off
    c_cut_kappa :
    cover property (@(posedge clk) disable iff (!rst_n) reject[AHS_TF_REJ_KAPPA]);

    c_cut_dz :
    cover property (@(posedge clk) disable iff (!rst_n) reject[AHS_TF_REJ_DZ]);

    c_cut_charge_positive :
    cover property (@(posedge clk) disable iff (!rst_n) reject[AHS_TF_REJ_CHARGE] && charge_q == AHS_TF_CHARGE_POS);

    c_cut_charge_negative :
    cover property (@(posedge clk) disable iff (!rst_n) reject[AHS_TF_REJ_CHARGE] && charge_q == AHS_TF_CHARGE_NEG);

    c_cut_passed :
    cover property (@(posedge clk) disable iff (!rst_n) track);
    // verilog_format: on

endmodule

bind ahs_tf_fit ahs_tf_fit_cov u_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .reject(ev_reject),
    .track (ev_track),
    .charge(cut_charge)
);
