// ============================================================================
// ahs_tf_pair_enum_cov.sv : candidate cap and credit cover points
// ============================================================================
module ahs_tf_pair_enum_cov (
    input wire clk,
    input wire rst_n,
    input wire cap_mid_seed,
    input wire credit_empty,
    input wire item_waiting,
    input wire fit_full
);

    // verilog_format: off
    c_cap_mid_seed :
    cover property (@(posedge clk) disable iff (!rst_n) cap_mid_seed);

    c_credit_zero :
    cover property (@(posedge clk) disable iff (!rst_n) credit_empty && item_waiting);

    c_credit_zero_fit_full :
    cover property (@(posedge clk) disable iff (!rst_n) credit_empty && item_waiting && fit_full);
    // verilog_format: on

endmodule

// The fit's stage valid bits are reached from the top, because the cover
// point joins two units.
bind ahs_tf_top ahs_tf_pair_enum_cov u_pair_enum_cov (
    .clk         (clk),
    .rst_n       (u_pair_enum.rst_n),
    .cap_mid_seed(u_pair_enum.fire_pair && (u_pair_enum.left_q == 4'd1)
                  && (!u_pair_enum.outer_done || (u_pair_enum.inner_groups_rest != '0))),
    .credit_empty(u_pair_enum.credit_q == '0),
    .item_waiting(u_pair_enum.cur_valid_q),
    .fit_full    (&u_fit.stage_valid)
);
