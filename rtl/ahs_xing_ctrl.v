// ============================================================================
// ahs_xing_ctrl.v : crossing isolate and clear handshake
// ============================================================================
module ahs_xing_ctrl (
    input  wire                   link_clk,
    input  wire                   link_rst_raw_n,
    input  wire                   sort_clk,
    input  wire                   sort_rst_raw_n,

    // link-side crossing control
    output wire                   link_hold,
    output wire                   link_clear,

    // sort-side crossing control
    output wire                   sort_hold,
    output wire                   sort_clear,

    // each side's view of the other domain's reset
    output wire                   link_sees_sort_reset,
    output wire                   sort_sees_link_reset
);
endmodule
