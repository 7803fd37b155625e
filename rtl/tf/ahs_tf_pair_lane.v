// ============================================================================
// ahs_tf_pair_lane.v : outer hits predicted from one inner hit
// ============================================================================
module ahs_tf_pair_lane #(
    parameter H = 32
) (
    input wire clk,

    // ratios, and the pair windows of the item at the bounds stage
    input wire [15:0] ratio_phi,
    input wire [15:0] ratio_z,
    input wire [15:0] pair_wp,
    input wire [15:0] pair_wz,

    // window fields of the store
    input wire [4*H*16-1:0] win_in_phi,
    input wire [4*H*16-1:0] win_in_z,
    input wire [4*H*16-1:0] win_out_phi,
    input wire [4*H*16-1:0] win_out_z,

    // inner hit picked in this clock
    input wire [4*H-1:0] pick_inner_select,
    input wire [   15:0] pick_seed_phi,
    input wire [   15:0] pick_seed_z,
    input wire [2*H-1:0] pick_outer,
    input wire [    3:0] pick_prev_select,
    input wire [    3:0] pick_cur_select,

    // narrowed outer vector, seven clocks later
    output reg [      2*H-1:0] narrow_outer,
    output reg [$clog2(2*H):0] narrow_count,
    output reg [$clog2(2*H):0] match_count
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam COUNT_W = $clog2(2 * H) + 1;
    localparam FRAC    = AHS_TF_RATIO_FRAC;
    localparam PHI_P_W = AHS_TF_PHI_W + FRAC;
    localparam Z_DIF_W = AHS_TF_COORD_W + 1;
    localparam Z_P_W   = Z_DIF_W + AHS_TF_RATIO_W + 1;
    localparam ZB_W    = AHS_TF_COORD_W + 2;
    localparam ZP_W    = Z_P_W - FRAC;
    localparam ZE_W    = ZP_W + 1;

    localparam signed [ZE_W-1:0] ZB_MIN = -(1 <<< (ZB_W - 1));
    localparam signed [ZE_W-1:0] ZB_MAX = (1 <<< (ZB_W - 1)) - 1;
    // verilog_format: on

    genvar gh;
    genvar ge;

    // ------------------------------------------------------------------------
    // Stage 1 : picked inner hit and seed
    // ------------------------------------------------------------------------
    reg [4*H-1:0] n1_inner_select_q;
    reg [   15:0] n1_seed_phi_q;
    reg [   15:0] n1_seed_z_q;
    reg [2*H-1:0] n1_outer_q;
    reg [    3:0] n1_prev_select_q;
    reg [    3:0] n1_cur_select_q;

    always @(posedge clk) begin
        n1_inner_select_q <= pick_inner_select;
        n1_seed_phi_q     <= pick_seed_phi;
        n1_seed_z_q       <= pick_seed_z;
        n1_outer_q        <= pick_outer;
        n1_prev_select_q  <= pick_prev_select;
        n1_cur_select_q   <= pick_cur_select;
    end

    // ------------------------------------------------------------------------
    // Stage 2 : inner fields and the seed less the inner hit
    // ------------------------------------------------------------------------
    reg     [       15:0] inner_phi;
    reg     [       15:0] inner_z;
    reg     [       15:0] n2_phi_diff_q;
    reg     [Z_DIF_W-1:0] n2_z_diff_q;
    reg     [       15:0] n2_seed_phi_q;
    reg     [       15:0] n2_seed_z_q;

    integer               entry;

    always @(*) begin
        inner_phi = 16'd0;
        inner_z   = 16'd0;
        for (entry = 0; entry < 4 * H; entry = entry + 1) begin
            inner_phi = inner_phi | (win_in_phi[16*entry+:16] & {16{n1_inner_select_q[entry]}});
            inner_z   = inner_z | (win_in_z[16*entry+:16] & {16{n1_inner_select_q[entry]}});
        end
    end

    always @(posedge clk) begin
        n2_phi_diff_q <= n1_seed_phi_q - inner_phi;
        n2_z_diff_q   <= {n1_seed_z_q[15], n1_seed_z_q} - {inner_z[15], inner_z};
        n2_seed_phi_q <= n1_seed_phi_q;
        n2_seed_z_q   <= n1_seed_z_q;
    end

    // ------------------------------------------------------------------------
    // Stages 3 and 4 : predictions as seed plus difference times ratio
    // ------------------------------------------------------------------------
    // The seed enters as the addend, shifted up by the fraction, so the
    // floor of the specification is the upper bits of the sum.
    wire [PHI_P_W-1:0] phi_product;
    wire [  Z_P_W-1:0] z_product;

    ahs_tf_mul #(
        .A_W     (AHS_TF_PHI_W),
        .B_W     (AHS_TF_RATIO_W),
        .P_W     (PHI_P_W),
        .A_SIGNED(1),
        .B_SIGNED(0),
        .SUBTRACT(0)
    ) u_phi_mul (
        .clk  (clk),
        .mul_a(n2_phi_diff_q),
        .mul_b(ratio_phi),
        .mul_c({n2_seed_phi_q, {FRAC{1'b0}}}),
        .mul_p(phi_product)
    );

    ahs_tf_mul #(
        .A_W     (Z_DIF_W),
        .B_W     (AHS_TF_RATIO_W),
        .P_W     (Z_P_W),
        .A_SIGNED(1),
        .B_SIGNED(0),
        .SUBTRACT(0)
    ) u_z_mul (
        .clk  (clk),
        .mul_a(n2_z_diff_q),
        .mul_b(ratio_z),
        .mul_c({{(Z_P_W - FRAC - 16) {n2_seed_z_q[15]}}, n2_seed_z_q, {FRAC{1'b0}}}),
        .mul_p(z_product)
    );

    // Outer vector and slot selects travel beside the multipliers
    wire [2*H-1:0] n4_outer;
    wire [    3:0] n4_prev_select;
    wire [    3:0] n4_cur_select;

    ahs_tf_delay #(
        .WIDTH (2 * H + 8),
        .STAGES(3)
    ) u_n4_delay (
        .clk      (clk),
        .delay_in ({n1_outer_q, n1_prev_select_q, n1_cur_select_q}),
        .delay_out({n4_outer, n4_prev_select, n4_cur_select})
    );

    // ------------------------------------------------------------------------
    // Stage 5 : pair windows around the predictions
    // ------------------------------------------------------------------------
    wire        [    15:0] predict_phi;
    wire signed [ZP_W-1:0] predict_z;
    wire signed [ZE_W-1:0] z_low;
    wire signed [ZE_W-1:0] z_high;
    reg                    n5_phi_all_q;
    reg                    n5_phi_wrap_q;
    reg         [    15:0] n5_phi_low_q;
    reg         [    15:0] n5_phi_high_q;
    reg         [ZB_W-1:0] n5_z_low_q;
    reg         [ZB_W-1:0] n5_z_high_q;
    reg         [ 2*H-1:0] n5_outer_q;
    reg         [     3:0] n5_prev_select_q;
    reg         [     3:0] n5_cur_select_q;

    assign predict_phi = phi_product[FRAC+:16];
    assign predict_z   = z_product[FRAC+:ZP_W];
    assign z_low       = {predict_z[ZP_W-1], predict_z} - $signed({{(ZE_W - 16) {1'b0}}, pair_wz});
    assign z_high      = {predict_z[ZP_W-1], predict_z} + $signed({{(ZE_W - 16) {1'b0}}, pair_wz});

    // A zero ratio or a window of half a turn passes every azimuth. The z
    // bounds are clamped to ZB_W bits, which keeps every compare of a 16-bit
    // z exact.
    always @(posedge clk) begin
        n5_phi_all_q     <= (ratio_phi == 16'd0) || pair_wp[15];
        n5_phi_wrap_q    <= (predict_phi < pair_wp) || (predict_phi > ~pair_wp);
        n5_phi_low_q     <= predict_phi - pair_wp;
        n5_phi_high_q    <= predict_phi + pair_wp;
        n5_z_low_q       <= clamp_z(z_low);
        n5_z_high_q      <= clamp_z(z_high);
        n5_outer_q       <= n4_outer;
        n5_prev_select_q <= n4_prev_select;
        n5_cur_select_q  <= n4_cur_select;
    end

    function [ZB_W-1:0] clamp_z;
        input signed [ZE_W-1:0] bound;
        begin
            if (bound < ZB_MIN) begin
                clamp_z = ZB_MIN[ZB_W-1:0];
            end else if (bound > ZB_MAX) begin
                clamp_z = ZB_MAX[ZB_W-1:0];
            end else begin
                clamp_z = bound[ZB_W-1:0];
            end
        end
    endfunction

    // The fraction below the floor is dropped
    wire           unused_fraction = ^{phi_product[FRAC-1:0], z_product[FRAC-1:0]};

    // ------------------------------------------------------------------------
    // Stage 6 : every outer entry of slots B - 1 and B at once
    // ------------------------------------------------------------------------
    wire [2*H-1:0] in_window;
    wire           z_open;
    reg  [2*H-1:0] n6_outer_q;
    reg  [2*H-1:0] n6_match_q;

    assign z_open = (ratio_z == 16'd0);

    generate
        for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
            wire [3:0] slot;

            assign slot = (gh == 1) ? n5_cur_select_q : n5_prev_select_q;

            for (ge = 0; ge < H; ge = ge + 1) begin : g_entry
                wire [    15:0] phi;
                wire [    15:0] z_entry;
                wire [ZB_W-1:0] z;
                wire            phi_above;
                wire            phi_below;
                wire            phi_ok;
                wire            z_ok;

                assign phi = pick16(win_out_phi, slot, ge);
                assign z_entry = pick16(win_out_z, slot, ge);
                assign z = {{(ZB_W - 16) {z_entry[15]}}, z_entry};

                assign phi_above = (phi >= n5_phi_low_q);
                assign phi_below = (phi <= n5_phi_high_q);
                assign phi_ok = n5_phi_all_q || (n5_phi_wrap_q ? (phi_above || phi_below) : (phi_above && phi_below));
                assign z_ok = z_open || (($signed(
                    z
                ) >= $signed(
                    n5_z_low_q
                )) && ($signed(
                    z
                ) <= $signed(
                    n5_z_high_q
                )));

                assign in_window[H*gh+ge] = phi_ok && z_ok;
            end
        end
    endgenerate

    function [15:0] pick16;
        input [4*H*16-1:0] bus;
        input [3:0] slot;
        input integer entry_index;
        integer k;
        begin
            pick16 = 16'd0;
            for (k = 0; k < 4; k = k + 1) begin
                pick16 = pick16 | (bus[16*(k*H+entry_index)+:16] & {16{slot[k]}});
            end
        end
    endfunction

    always @(posedge clk) begin
        n6_outer_q <= n5_outer_q;
        n6_match_q <= n5_outer_q & in_window;
    end

    // ------------------------------------------------------------------------
    // Stage 7 : pairs kept and pairs of the inner hit
    // ------------------------------------------------------------------------
    wire [COUNT_W-1:0] kept;
    wire [COUNT_W-1:0] pairs;

    ahs_tf_popcount #(
        .N(2 * H)
    ) u_count_kept (
        .bits (n6_match_q),
        .count(kept)
    );

    ahs_tf_popcount #(
        .N(2 * H)
    ) u_count_pairs (
        .bits (n6_outer_q),
        .count(pairs)
    );

    always @(posedge clk) begin
        narrow_outer <= n6_match_q;
        narrow_count <= kept;
        match_count  <= pairs;
    end

endmodule
