// ============================================================================
// ahs_tf_fit.v : helix fit of triplet candidates and cuts
// ============================================================================
module ahs_tf_fit (
    input wire clk,
    input wire rst_n,

    // candidates and step markers
    input wire         fi_valid,
    input wire [  1:0] fi_kind,
    input wire [ 95:0] fi_word,
    input wire [  2:0] fi_prev,
    input wire [ 47:0] fi_x,
    input wire [ 47:0] fi_y,
    input wire [ 47:0] fi_z,
    input wire [181:0] fi_step,

    // tracks and step markers
    output reg          fo_valid,
    output reg  [  1:0] fo_kind,
    output reg  [ 95:0] fo_word,
    output reg  [  2:0] fo_prev,
    output reg  [ 31:0] fo_kappa,
    output reg  [ 31:0] fo_tanl,
    output reg  [ 31:0] fo_dz,
    output reg  [181:0] fo_step,
    output reg          fit_credit,
    output reg  [  2:0] ev_reject,
    output reg          ev_track,
    output wire         fit_idle
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Widths and stages
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam C_W      = AHS_TF_COORD_W;
    localparam DIFF_W   = C_W + 1;
    localparam SQUARE_W = 2 * C_W;
    localparam N_W      = 34;
    localparam Y_W      = 17;
    localparam E_W      = 5;
    localparam LEN_W    = 22;
    localparam SUM_W    = 23;
    localparam H_W      = 18;
    localparam CROSS_W  = 2 * H_W;
    localparam G_W      = 17;
    localparam P_W      = 5;
    localparam NUM_W    = 18;
    localparam FRAC_W   = 17;
    localparam DZ_P_W   = 35;
    localparam FIT_W    = AHS_TF_FIT_W;
    localparam CNT_W    = AHS_TF_CNT_W;
    localparam STEP_W   = AHS_TF_STEP_W;
    localparam TRACK_W  = 3 * AHS_TF_WORD_W + 3;

    // stage at which each result is registered, counted from fi_* as stage
    // 0; a product is ready two stages after its operands
    localparam STAGE_DIFF   = 1;
    localparam STAGE_SQUARE = STAGE_DIFF + 2;
    localparam STAGE_N      = STAGE_SQUARE + 1;
    localparam STAGE_Y      = STAGE_N + 7;
    localparam STAGE_UNIT   = STAGE_Y + 2;
    localparam STAGE_H      = STAGE_UNIT + 1;
    localparam STAGE_CROSS  = STAGE_H + 2;
    localparam STAGE_SIN    = STAGE_CROSS + 1;
    localparam STAGE_KAPPA  = STAGE_SIN + 3;
    localparam STAGE_SUM    = STAGE_N + 10;
    localparam STAGE_G      = STAGE_SUM + 5;
    localparam STAGE_FRAC   = STAGE_G + 2;
    localparam STAGE_TANL   = STAGE_FRAC + 1;
    localparam STAGE_DZ     = STAGE_FRAC + 2;
    localparam STAGE_CUT    = STAGE_DZ;

    localparam [31:0] FIT_MAX = 32'h7FFF_FFFF;
    localparam [31:0] FIT_MIN = 32'h8000_0001;
    localparam [31:0] FIT_LOW = 32'h8000_0000;
    localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
    // verilog_format: on

    // Low bits below each shift of the fixed-point steps are dropped, so those
    // signals carry a lint waiver.

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    function [FIT_W-1:0] saturate;
        input signed [39:0] value;
        begin
            if (value > $signed({8'd0, FIT_MAX})) begin
                saturate = FIT_MAX;
            end else if (value < $signed({8'hFF, FIT_MIN})) begin
                saturate = FIT_MIN;
            end else begin
                saturate = value[FIT_W-1:0];
            end
        end
    endfunction

    // kappa clamps to -(2^31 - 1) at the low end, tanl to -2^31.
    function [FIT_W-1:0] saturate_full;
        input signed [39:0] value;
        begin
            if (value > $signed({8'd0, FIT_MAX})) begin
                saturate_full = FIT_MAX;
            end else if (value < $signed({8'hFF, FIT_LOW})) begin
                saturate_full = FIT_LOW;
            end else begin
                saturate_full = value[FIT_W-1:0];
            end
        end
    endfunction

    function [CNT_W-1:0] count_up;
        input [CNT_W-1:0] count;
        begin
            count_up = (count == CNT_MAX) ? CNT_MAX : count + 1'b1;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Item valid, kind and payload
    // ------------------------------------------------------------------------
    // A track carries its hit words and flags, a marker its step record, in
    // one shared payload field.
    reg  [STAGE_CUT:1] stage_valid;
    wire [ STEP_W-1:0] payload_in;
    wire [        1:0] kind_cut;
    wire [ STEP_W-1:0] payload_cut;
    wire               fi_track = (fi_kind == AHS_TF_KIND_TRACK);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            stage_valid <= {STAGE_CUT{1'b0}};
        end else begin
            stage_valid <= {stage_valid[STAGE_CUT-1:1], fi_valid};
        end
    end

    assign payload_in = fi_track ? {{(STEP_W - TRACK_W) {1'b0}}, fi_prev, fi_word} : fi_step;

    ahs_tf_delay #(
        .WIDTH (2 + STEP_W),
        .STAGES(STAGE_CUT)
    ) u_delay_payload (
        .clk      (clk),
        .delay_in ({fi_kind, payload_in}),
        .delay_out({kind_cut, payload_cut})
    );

    // ------------------------------------------------------------------------
    // Hits in, from the registers of the enumerator
    // ------------------------------------------------------------------------
    wire signed [C_W-1:0] xa = fi_x[0+:C_W];
    wire signed [C_W-1:0] xb = fi_x[C_W+:C_W];
    wire signed [C_W-1:0] xc = fi_x[2*C_W+:C_W];
    wire signed [C_W-1:0] ya = fi_y[0+:C_W];
    wire signed [C_W-1:0] yb = fi_y[C_W+:C_W];
    wire signed [C_W-1:0] yc = fi_y[2*C_W+:C_W];
    wire signed [C_W-1:0] za = fi_z[0+:C_W];
    wire signed [C_W-1:0] zb = fi_z[C_W+:C_W];
    wire signed [C_W-1:0] zc = fi_z[2*C_W+:C_W];

    // ------------------------------------------------------------------------
    // Stage 1: chord vectors
    // ------------------------------------------------------------------------
    reg signed [DIFF_W-1:0] ux_s1;
    reg signed [DIFF_W-1:0] uy_s1;
    reg signed [DIFF_W-1:0] vx_s1;
    reg signed [DIFF_W-1:0] vy_s1;
    reg signed [DIFF_W-1:0] wx_s1;
    reg signed [DIFF_W-1:0] wy_s1;
    reg signed [DIFF_W-1:0] dzba_s1;
    reg signed [DIFF_W-1:0] dzca_s1;

    always @(posedge clk) begin
        ux_s1   <= {xb[C_W-1], xb} - {xa[C_W-1], xa};
        uy_s1   <= {yb[C_W-1], yb} - {ya[C_W-1], ya};
        vx_s1   <= {xc[C_W-1], xc} - {xb[C_W-1], xb};
        vy_s1   <= {yc[C_W-1], yc} - {yb[C_W-1], yb};
        wx_s1   <= {xc[C_W-1], xc} - {xa[C_W-1], xa};
        wy_s1   <= {yc[C_W-1], yc} - {ya[C_W-1], ya};
        dzba_s1 <= {zb[C_W-1], zb} - {za[C_W-1], za};
        dzca_s1 <= {zc[C_W-1], zc} - {za[C_W-1], za};
    end

    // ------------------------------------------------------------------------
    // Stages 2 to 4: squared lengths
    // ------------------------------------------------------------------------
    // A difference is at most 2^16 - 1 in size, so each square is exact at
    // 32 bits.
    // A zero length is flagged from the vector and replaced by 1.
    wire [SQUARE_W-1:0] square_s3[0:5];
    wire [  DIFF_W-1:0] square_in[0:5];
    reg  [         2:0] zero_s2;
    reg  [         2:0] zero_s3;
    reg  [     N_W-1:0] n_u_s4;
    reg  [     N_W-1:0] n_v_s4;
    reg  [     N_W-1:0] n_w_s4;

    assign square_in[0] = ux_s1;
    assign square_in[1] = uy_s1;
    assign square_in[2] = vx_s1;
    assign square_in[3] = vy_s1;
    assign square_in[4] = wx_s1;
    assign square_in[5] = wy_s1;

    genvar term;

    generate
        for (term = 0; term < 6; term = term + 1) begin : g_square
            ahs_tf_mul #(
                .A_W     (DIFF_W),
                .B_W     (DIFF_W),
                .P_W     (SQUARE_W),
                .A_SIGNED(1),
                .B_SIGNED(1)
            ) u_mul_square (
                .clk  (clk),
                .mul_a(square_in[term]),
                .mul_b(square_in[term]),
                .mul_c({SQUARE_W{1'b0}}),
                .mul_p(square_s3[term])
            );
        end
    endgenerate

    always @(posedge clk) begin
        zero_s2[0] <= (ux_s1 == {DIFF_W{1'b0}}) && (uy_s1 == {DIFF_W{1'b0}});
        zero_s2[1] <= (vx_s1 == {DIFF_W{1'b0}}) && (vy_s1 == {DIFF_W{1'b0}});
        zero_s2[2] <= (wx_s1 == {DIFF_W{1'b0}}) && (wy_s1 == {DIFF_W{1'b0}});
        zero_s3    <= zero_s2;
    end

    // A zero length is the only case with both squares zero, so the flag
    // enters as the carry in.
    wire [N_W-1:0] n_sum[0:2];

    generate
        for (term = 0; term < 3; term = term + 1) begin : g_length
            ahs_tf_add #(
                .WIDTH(N_W)
            ) u_add_length (
                .add_a  ({2'b00, square_s3[2*term]}),
                .add_b  ({2'b00, square_s3[2*term+1]}),
                .add_cin(zero_s3[term]),
                .add_sum(n_sum[term])
            );
        end
    endgenerate

    always @(posedge clk) begin
        n_u_s4 <= n_sum[0];
        n_v_s4 <= n_sum[1];
        n_w_s4 <= n_sum[2];
    end

    // ------------------------------------------------------------------------
    // Reciprocal lengths
    // ------------------------------------------------------------------------
    wire [  Y_W-1:0] y_u;
    wire [  Y_W-1:0] y_v;
    wire [  Y_W-1:0] y_w;
    wire [  E_W-1:0] e_u;
    wire [  E_W-1:0] e_v;
    wire [  E_W-1:0] e_w;
    wire [LEN_W-1:0] len_u;
    wire [LEN_W-1:0] len_v;
    wire             len_u_zero;
    wire             len_v_zero;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [LEN_W-1:0] len_w;
    wire             len_w_zero;
    /* verilator lint_on UNUSEDSIGNAL */

    ahs_tf_rsqrt u_rsqrt_u (
        .clk           (clk),
        .rsqrt_n       (n_u_s4),
        .rsqrt_y       (y_u),
        .rsqrt_e       (e_u),
        .rsqrt_len     (len_u),
        .rsqrt_len_zero(len_u_zero)
    );

    ahs_tf_rsqrt u_rsqrt_v (
        .clk           (clk),
        .rsqrt_n       (n_v_s4),
        .rsqrt_y       (y_v),
        .rsqrt_e       (e_v),
        .rsqrt_len     (len_v),
        .rsqrt_len_zero(len_v_zero)
    );

    ahs_tf_rsqrt u_rsqrt_w (
        .clk           (clk),
        .rsqrt_n       (n_w_s4),
        .rsqrt_y       (y_w),
        .rsqrt_e       (e_w),
        .rsqrt_len     (len_w),
        .rsqrt_len_zero(len_w_zero)
    );

    // ------------------------------------------------------------------------
    // Curvature: unit chord vectors
    // ------------------------------------------------------------------------
    wire [  4*DIFF_W-1:0] chord_y;
    wire [     2*E_W-1:0] e_uv_unit;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DIFF_W+Y_W-1:0] unit_p_s13  [0:3];
    wire [DIFF_W+Y_W-1:0] unit_shifted[0:3];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [    DIFF_W-1:0] unit_in     [0:3];
    wire [       Y_W-1:0] unit_y      [0:3];
    wire [       E_W-1:0] unit_e      [0:3];
    reg  [       H_W-1:0] unit_s14    [0:3];

    ahs_tf_delay #(
        .WIDTH (4 * DIFF_W),
        .STAGES(STAGE_Y - STAGE_DIFF)
    ) u_delay_chords (
        .clk      (clk),
        .delay_in ({vy_s1, vx_s1, uy_s1, ux_s1}),
        .delay_out(chord_y)
    );

    ahs_tf_delay #(
        .WIDTH (2 * E_W),
        .STAGES(STAGE_UNIT - STAGE_Y)
    ) u_delay_e_uv (
        .clk      (clk),
        .delay_in ({e_v, e_u}),
        .delay_out(e_uv_unit)
    );

    assign unit_in[0] = chord_y[0+:DIFF_W];
    assign unit_in[1] = chord_y[DIFF_W+:DIFF_W];
    assign unit_in[2] = chord_y[2*DIFF_W+:DIFF_W];
    assign unit_in[3] = chord_y[3*DIFF_W+:DIFF_W];
    assign unit_y[0]  = y_u;
    assign unit_y[1]  = y_u;
    assign unit_y[2]  = y_v;
    assign unit_y[3]  = y_v;
    assign unit_e[0]  = e_uv_unit[0+:E_W];
    assign unit_e[1]  = e_uv_unit[0+:E_W];
    assign unit_e[2]  = e_uv_unit[E_W+:E_W];
    assign unit_e[3]  = e_uv_unit[E_W+:E_W];

    // hux = (ux yu) >> (17 - eu), and likewise for uy, vx and vy; each lies
    // within 2^16 (1 + 2^-14) in size.
    generate
        for (term = 0; term < 4; term = term + 1) begin : g_unit
            ahs_tf_mul #(
                .A_W     (DIFF_W),
                .B_W     (Y_W),
                .A_SIGNED(1),
                .B_SIGNED(0)
            ) u_mul_unit (
                .clk  (clk),
                .mul_a(unit_in[term]),
                .mul_b(unit_y[term]),
                .mul_c({(DIFF_W + Y_W) {1'b0}}),
                .mul_p(unit_p_s13[term])
            );

            assign unit_shifted[term] = $signed(unit_p_s13[term]) >>> (5'd17 - unit_e[term]);

            always @(posedge clk) begin
                unit_s14[term] <= unit_shifted[term][H_W-1:0];
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Curvature: sine of the turn and kappa
    // ------------------------------------------------------------------------
    wire [CROSS_W-1:0] cross_a_s16;
    wire [CROSS_W-1:0] cross_b_s16;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [  CROSS_W:0] cross_diff;
    wire [H_W+Y_W-1:0] kappa_p_s19;
    wire [H_W+Y_W-1:0] kappa_shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [    H_W-1:0] sin_s17;
    wire [    Y_W-1:0] y_w_sin;
    wire [    E_W-1:0] e_w_kappa;
    reg  [  FIT_W-1:0] kappa_s20;

    ahs_tf_mul #(
        .A_W     (H_W),
        .B_W     (H_W),
        .A_SIGNED(1),
        .B_SIGNED(1)
    ) u_mul_cross_a (
        .clk  (clk),
        .mul_a(unit_s14[0]),
        .mul_b(unit_s14[3]),
        .mul_c({CROSS_W{1'b0}}),
        .mul_p(cross_a_s16)
    );

    ahs_tf_mul #(
        .A_W     (H_W),
        .B_W     (H_W),
        .A_SIGNED(1),
        .B_SIGNED(1)
    ) u_mul_cross_b (
        .clk  (clk),
        .mul_a(unit_s14[1]),
        .mul_b(unit_s14[2]),
        .mul_c({CROSS_W{1'b0}}),
        .mul_p(cross_b_s16)
    );

    assign cross_diff = {cross_a_s16[CROSS_W-1], cross_a_s16} - {cross_b_s16[CROSS_W-1], cross_b_s16};

    always @(posedge clk) begin
        sin_s17 <= cross_diff[16+:H_W];
    end

    ahs_tf_delay #(
        .WIDTH (Y_W),
        .STAGES(STAGE_SIN - STAGE_Y)
    ) u_delay_y_w (
        .clk      (clk),
        .delay_in (y_w),
        .delay_out(y_w_sin)
    );

    ahs_tf_delay #(
        .WIDTH (E_W),
        .STAGES(STAGE_SIN + 2 - STAGE_Y)
    ) u_delay_e_w (
        .clk      (clk),
        .delay_in (e_w),
        .delay_out(e_w_kappa)
    );

    ahs_tf_mul #(
        .A_W     (H_W),
        .B_W     (Y_W),
        .A_SIGNED(1),
        .B_SIGNED(0)
    ) u_mul_kappa (
        .clk  (clk),
        .mul_a(sin_s17),
        .mul_b(y_w_sin),
        .mul_c({(H_W + Y_W) {1'b0}}),
        .mul_p(kappa_p_s19)
    );

    assign kappa_shifted = $signed(kappa_p_s19) >>> (5'd16 - e_w_kappa);

    always @(posedge clk) begin
        kappa_s20 <= saturate({{(40 - H_W - Y_W) {kappa_shifted[H_W+Y_W-1]}}, kappa_shifted});
    end

    // ------------------------------------------------------------------------
    // Dip: chord sum and its reciprocal
    // ------------------------------------------------------------------------
    reg  [SUM_W-1:0] chord_sum_s14;
    reg  [LEN_W-1:0] len_u_s14;
    wire [SUM_W-1:0] chord_sum;
    wire [  G_W-1:0] recip_g;
    wire [  P_W-1:0] recip_p;
    wire [NUM_W-1:0] recip_num_norm;

    // Both lengths come straight from the last shift of their units. A zero
    // sum needs both lengths zero, so that case enters as the carry in.
    ahs_tf_add #(
        .WIDTH(SUM_W)
    ) u_add_chords (
        .add_a  ({1'b0, len_u}),
        .add_b  ({1'b0, len_v}),
        .add_cin(len_u_zero && len_v_zero),
        .add_sum(chord_sum)
    );

    always @(posedge clk) begin
        chord_sum_s14 <= chord_sum;
        len_u_s14     <= len_u;
    end

    ahs_tf_recip u_recip (
        .clk           (clk),
        .recip_den     (chord_sum_s14),
        .recip_num     (len_u_s14),
        .recip_g       (recip_g),
        .recip_p       (recip_p),
        .recip_num_norm(recip_num_norm)
    );

    // ------------------------------------------------------------------------
    // Dip: tan lambda and the middle-hit fraction
    // ------------------------------------------------------------------------
    wire [    DIFF_W-1:0] dzca_g;
    wire [    DIFF_W-1:0] dzca_frac;
    wire [    DIFF_W-1:0] dzba_frac;
    wire [DIFF_W+G_W-1:0] tanl_p_s21;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ NUM_W+G_W-1:0] frac_p_s21;
    wire [          39:0] tanl_shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [       P_W-1:0] p_frac;
    wire [          39:0] tanl_scaled;
    reg  [     FIT_W-1:0] tanl_s22;

    ahs_tf_delay #(
        .WIDTH (DIFF_W),
        .STAGES(STAGE_G - STAGE_DIFF)
    ) u_delay_dzca_g (
        .clk      (clk),
        .delay_in (dzca_s1),
        .delay_out(dzca_g)
    );

    ahs_tf_delay #(
        .WIDTH (DIFF_W),
        .STAGES(STAGE_FRAC - STAGE_G)
    ) u_delay_dzca_frac (
        .clk      (clk),
        .delay_in (dzca_g),
        .delay_out(dzca_frac)
    );

    ahs_tf_delay #(
        .WIDTH (DIFF_W),
        .STAGES(STAGE_FRAC - STAGE_DIFF)
    ) u_delay_dzba (
        .clk      (clk),
        .delay_in (dzba_s1),
        .delay_out(dzba_frac)
    );

    ahs_tf_delay #(
        .WIDTH (P_W),
        .STAGES(STAGE_FRAC - STAGE_G)
    ) u_delay_p (
        .clk      (clk),
        .delay_in (recip_p),
        .delay_out(p_frac)
    );

    ahs_tf_mul #(
        .A_W     (DIFF_W),
        .B_W     (G_W),
        .A_SIGNED(1),
        .B_SIGNED(0)
    ) u_mul_tanl (
        .clk  (clk),
        .mul_a(dzca_g),
        .mul_b(recip_g),
        .mul_c({(DIFF_W + G_W) {1'b0}}),
        .mul_p(tanl_p_s21)
    );

    ahs_tf_mul #(
        .A_W(NUM_W),
        .B_W(G_W)
    ) u_mul_frac (
        .clk  (clk),
        .mul_a(recip_num_norm),
        .mul_b(recip_g),
        .mul_c({(NUM_W + G_W) {1'b0}}),
        .mul_p(frac_p_s21)
    );

    // The shift is right by 19 - p, or left by p - 19 for p above 19: the
    // product is taken 3 bits up and then shifted right by 22 - p.
    assign tanl_scaled = {{(40 - DIFF_W - G_W - 3) {tanl_p_s21[DIFF_W+G_W-1]}}, tanl_p_s21, 3'b000};
    assign tanl_shifted = $signed(tanl_scaled) >>> (5'd22 - p_frac);

    always @(posedge clk) begin
        tanl_s22 <= saturate_full(tanl_shifted);
    end

    // ------------------------------------------------------------------------
    // Dip: middle-hit residual
    // ------------------------------------------------------------------------
    // dz = (dzba << 8) - ((dzca frac) >> 8) is formed as
    // (dzba 2^16 + 255 - dzca frac) >> 8, which rounds the same way, so the
    // subtraction rides in the multiplier.
    wire [DZ_P_W-1:0] dz_addend;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DZ_P_W-1:0] dz_p_s23;
    /* verilator lint_on UNUSEDSIGNAL */

    assign dz_addend = {{(DZ_P_W - DIFF_W - 16) {dzba_frac[DIFF_W-1]}}, dzba_frac, 16'h00FF};

    ahs_tf_mul #(
        .A_W     (DIFF_W),
        .B_W     (FRAC_W),
        .P_W     (DZ_P_W),
        .A_SIGNED(1),
        .B_SIGNED(0),
        .SUBTRACT(1)
    ) u_mul_dz (
        .clk  (clk),
        .mul_a(dzca_frac),
        .mul_b(frac_p_s21[18+:FRAC_W]),
        .mul_c(dz_addend),
        .mul_p(dz_p_s23)
    );

    // ------------------------------------------------------------------------
    // Results at the cut stage
    // ------------------------------------------------------------------------
    wire [FIT_W-1:0] kappa_cut;
    wire [FIT_W-1:0] tanl_cut;
    wire [FIT_W-1:0] dz_cut;

    assign dz_cut = {{(FIT_W - DZ_P_W + 8) {dz_p_s23[DZ_P_W-1]}}, dz_p_s23[DZ_P_W-1:8]};

    ahs_tf_delay #(
        .WIDTH (FIT_W),
        .STAGES(STAGE_DZ - STAGE_KAPPA)
    ) u_delay_kappa (
        .clk      (clk),
        .delay_in (kappa_s20),
        .delay_out(kappa_cut)
    );

    ahs_tf_delay #(
        .WIDTH (FIT_W),
        .STAGES(STAGE_DZ - STAGE_TANL)
    ) u_delay_tanl (
        .clk      (clk),
        .delay_in (tanl_s22),
        .delay_out(tanl_cut)
    );

    // ------------------------------------------------------------------------
    // Cuts of the step
    // ------------------------------------------------------------------------
    // The header record sets the cuts for the tracks behind it. The negated
    // limits are kept so that each test is a pair of compares.
    reg         [AHS_TF_CHARGE_W-1:0] cut_charge;
    reg         [          FIT_W-1:0] cut_kappa_max;
    reg         [          FIT_W-1:0] cut_dz_max;
    reg signed  [            FIT_W:0] cut_kappa_min;
    reg signed  [            FIT_W:0] cut_dz_min;
    wire                              item_cut = stage_valid[STAGE_CUT];
    wire                              header_cut = item_cut && (kind_cut == AHS_TF_KIND_HEADER);
    wire                              trailer_cut = item_cut && (kind_cut == AHS_TF_KIND_TRAILER);
    wire                              track_cut = item_cut && (kind_cut == AHS_TF_KIND_TRACK);
    wire        [          FIT_W-1:0] step_kappa_max = payload_cut[AHS_TF_SH_KAPPA_LSB+:FIT_W];
    wire        [          FIT_W-1:0] step_dz_max = payload_cut[AHS_TF_SH_DZ_LSB+:FIT_W];
    wire signed [            FIT_W:0] kappa_wide = {kappa_cut[FIT_W-1], kappa_cut};
    wire signed [            FIT_W:0] dz_wide = {dz_cut[FIT_W-1], dz_cut};
    wire                              kappa_ok;
    wire                              dz_ok;
    reg                               charge_ok;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cut_charge    <= AHS_TF_CHARGE_ANY;
            cut_kappa_max <= {FIT_W{1'b0}};
            cut_dz_max    <= {FIT_W{1'b0}};
            cut_kappa_min <= {(FIT_W + 1) {1'b0}};
            cut_dz_min    <= {(FIT_W + 1) {1'b0}};
        end else if (header_cut) begin
            cut_charge    <= payload_cut[AHS_TF_SH_CHARGE_LSB+:AHS_TF_CHARGE_W];
            cut_kappa_max <= step_kappa_max;
            cut_dz_max    <= step_dz_max;
            cut_kappa_min <= -$signed({1'b0, step_kappa_max});
            cut_dz_min    <= -$signed({1'b0, step_dz_max});
        end
    end

    assign kappa_ok = (kappa_wide <= $signed(
        {1'b0, cut_kappa_max}
    )) && (kappa_wide >= cut_kappa_min);
    assign dz_ok = (dz_wide <= $signed({1'b0, cut_dz_max})) && (dz_wide >= cut_dz_min);

    always @(*) begin
        case (cut_charge)
            AHS_TF_CHARGE_POS: charge_ok = !kappa_cut[FIT_W-1];
            AHS_TF_CHARGE_NEG: charge_ok = kappa_cut[FIT_W-1] || (kappa_cut == {FIT_W{1'b0}});
            default:           charge_ok = 1'b1;
        endcase
    end

    // ------------------------------------------------------------------------
    // Verdict, rejection counts and outputs
    // ------------------------------------------------------------------------
    wire              reject_kappa = track_cut && !kappa_ok;
    wire              reject_dz = track_cut && kappa_ok && !dz_ok;
    wire              reject_charge = track_cut && kappa_ok && dz_ok && !charge_ok;
    wire              track_pass = track_cut && kappa_ok && dz_ok && charge_ok;
    reg  [ CNT_W-1:0] rej_kappa_count;
    reg  [ CNT_W-1:0] rej_dz_count;
    reg  [ CNT_W-1:0] rej_charge_count;
    reg  [STEP_W-1:0] step_filled;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rej_kappa_count  <= {CNT_W{1'b0}};
            rej_dz_count     <= {CNT_W{1'b0}};
            rej_charge_count <= {CNT_W{1'b0}};
        end else if (header_cut || trailer_cut) begin
            rej_kappa_count  <= {CNT_W{1'b0}};
            rej_dz_count     <= {CNT_W{1'b0}};
            rej_charge_count <= {CNT_W{1'b0}};
        end else begin
            if (reject_kappa) begin
                rej_kappa_count <= count_up(rej_kappa_count);
            end
            if (reject_dz) begin
                rej_dz_count <= count_up(rej_dz_count);
            end
            if (reject_charge) begin
                rej_charge_count <= count_up(rej_charge_count);
            end
        end
    end

    always @(*) begin
        step_filled = payload_cut;
        if (kind_cut == AHS_TF_KIND_TRAILER) begin
            step_filled[AHS_TF_ST_REJ_K_LSB+:CNT_W]  = rej_kappa_count;
            step_filled[AHS_TF_ST_REJ_DZ_LSB+:CNT_W] = rej_dz_count;
            step_filled[AHS_TF_ST_REJ_Q_LSB+:CNT_W]  = rej_charge_count;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fo_valid   <= 1'b0;
            fit_credit <= 1'b0;
            ev_reject  <= {AHS_TF_REJ_CAUSES{1'b0}};
            ev_track   <= 1'b0;
        end else begin
            fo_valid   <= item_cut && ((kind_cut != AHS_TF_KIND_TRACK) || track_pass);
            fit_credit <= track_cut && !track_pass;
            ev_reject  <= {reject_charge, reject_dz, reject_kappa};
            ev_track   <= track_pass;
        end
    end

    always @(posedge clk) begin
        fo_kind  <= kind_cut;
        fo_word  <= payload_cut[0+:3*AHS_TF_WORD_W];
        fo_prev  <= payload_cut[3*AHS_TF_WORD_W+:3];
        fo_kappa <= kappa_cut;
        fo_tanl  <= tanl_cut;
        fo_dz    <= dz_cut;
        fo_step  <= step_filled;
    end

    assign fit_idle = !(|stage_valid) && !fo_valid;

endmodule
