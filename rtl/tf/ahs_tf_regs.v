// ============================================================================
// ahs_tf_regs.v : track finder APB4 registers and counters
// ============================================================================
module ahs_tf_regs #(
    parameter LINKS     = 12,
    parameter H         = 32,
    parameter OUT_DEPTH = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    // settings
    output wire        cfg_enable,
    output wire [ 1:0] cfg_charge,
    output wire [ 1:0] cfg_wt,
    output wire [15:0] cfg_wp_in,
    output wire [15:0] cfg_wz_in,
    output wire [15:0] cfg_wp_out,
    output wire [15:0] cfg_wz_out,
    output wire [31:0] cfg_kappa_max,
    output wire [31:0] cfg_dz_max,
    output wire [ 3:0] cfg_cand_max,
    output wire [15:0] cfg_wp_pair,
    output wire [15:0] cfg_wz_pair,
    output wire [15:0] cfg_ratio_phi,
    output wire [15:0] cfg_ratio_z,
    // geometry table access
    output wire        geo_wr_en,
    output wire [ 3:0] geo_wr_link,
    output wire [ 2:0] geo_wr_index,
    output wire [31:0] geo_wr_data,
    output wire [ 3:0] geo_wr_strb,
    output wire [ 3:0] geo_rd_link,
    output wire [ 2:0] geo_rd_index,
    input  wire [31:0] geo_rd_data,
    // status
    input  wire        rx_idle,
    input  wire        rx_held,
    input  wire        core_idle,
    input  wire        fit_idle,
    input  wire [ 7:0] st_slot_state,
    // counter events
    input  wire        rx_commit,
    input  wire [ 5:0] rx_fmt_error,
    input  wire        st_commit,
    input  wire [20:0] st_commit_taken,
    input  wire [47:0] st_commit_drop,
    input  wire [15:0] st_commit_unused,
    input  wire        ev_seed,
    input  wire        ev_cand,
    input  wire [15:0] ev_cap_drops,
    input  wire [15:0] ev_cut_pairs,
    input  wire [ 2:0] ev_reject,
    input  wire        ev_track
);

    `include "ahs_tf_defs.vh"

    // ------------------------------------------------------------------------
    // Build constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam REG_W     = 32;
    localparam INC_W     = 19;
    localparam COUNTERS  = AHS_TF_COUNTERS;
    localparam INDEX_W   = 5;
    localparam GEO_LINK_W = AHS_TF_LINK_W;

    localparam integer LINKS_I     = LINKS;
    localparam integer H_I         = H;
    localparam integer OUT_DEPTH_I = OUT_DEPTH;

    localparam [4:0]               BUILD_LINKS = LINKS_I[4:0];
    localparam [6:0]               BUILD_H     = H_I[6:0];
    localparam [15:0]              BUILD_DEPTH = OUT_DEPTH_I[15:0];
    localparam [GEO_LINK_W:0]      LINK_COUNT  = LINKS_I[GEO_LINK_W:0];
    localparam [AHS_TF_WT_W-1:0]   WT_MAX      = 2'd2;
    localparam [AHS_TF_CAND_W-1:0] CAND_MIN    = 4'd1;
    // verilog_format: on

    localparam [REG_W-1:0] BUILD_VALUE = {BUILD_DEPTH, 1'b0, BUILD_H, 3'd0, BUILD_LINKS};

    function [REG_W-1:0] add_saturate;
        input [REG_W-1:0] count;
        input [INC_W-1:0] increment;
        reg [REG_W:0] sum;
        begin
            sum          = {1'b0, count} + {{(REG_W - INC_W + 1) {1'b0}}, increment};
            add_saturate = sum[REG_W] ? {REG_W{1'b1}} : sum[REG_W-1:0];
        end
    endfunction

    // ------------------------------------------------------------------------
    // Idle
    // ------------------------------------------------------------------------
    reg  enable_q;
    wire status_idle;

    assign status_idle = !enable_q && rx_idle && core_idle && fit_idle;

    // ------------------------------------------------------------------------
    // Address decode
    // ------------------------------------------------------------------------
    // Decoded on the port address in the setup cycle and registered, so the
    // write enables and the read multiplexer start from flops.
    wire [GEO_LINK_W-1:0] decode_geo_link;
    wire                  decode_global;
    wire                  decode_counter;
    wire                  decode_geometry;
    wire                  decode_ratio;
    wire                  decode_mapped;

    assign decode_geo_link = apb_paddr[8:5];
    assign decode_global = (apb_paddr[11:6] == 6'd0);
    assign decode_ratio = (apb_paddr[11:3] == AHS_TF_REG_RATIO_PHI[11:3]);
    assign decode_counter = (apb_paddr[11:8] == 4'd0) && (apb_paddr[7:2] >= AHS_TF_REG_COUNTERS[7:2]) &&
        (apb_paddr[7:2] < AHS_TF_REG_COUNTERS[7:2] + COUNTERS);
    assign decode_geometry = (apb_paddr[11:9] == AHS_TF_REG_GEOMETRY[11:9]) &&
        ({1'b0, decode_geo_link} < LINK_COUNT);
    assign decode_mapped = decode_global || decode_counter || decode_geometry;

    // ------------------------------------------------------------------------
    // APB transfer sequencing
    // ------------------------------------------------------------------------
    // A geometry or ratio write is refused unless the block was idle in the
    // setup cycle.
    wire [     11:2] access_addr;
    wire             access_write;
    wire             access_ok;
    wire             reg_write;
    reg  [REG_W-1:0] read_value;
    wire             decode_ok;
    wire             remote_start;
    wire [      1:0] apb_state;

    assign decode_ok = decode_mapped && !(apb_pwrite && (decode_geometry || decode_ratio) && !status_idle);

    ahs_apb_slave u_apb (
        .clk          (clk),
        .rst_n        (rst_n),
        .apb_psel     (apb_psel),
        .apb_penable  (apb_penable),
        .apb_pwrite   (apb_pwrite),
        .apb_paddr    (apb_paddr[11:2]),
        .apb_prdata   (apb_prdata),
        .apb_pready   (apb_pready),
        .apb_pslverr  (apb_pslverr),
        .decode_ok    (decode_ok),
        .decode_remote(1'b0),
        .remote_free  (1'b0),
        .access_addr  (access_addr),
        .access_write (access_write),
        .access_ok    (access_ok),
        .reg_write    (reg_write),
        .read_value   (read_value),
        .remote_start (remote_start),
        .remote_end   (1'b0),
        .remote_error (1'b0),
        .remote_rdata ({REG_W{1'b0}}),
        .state        (apb_state)
    );

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------
    reg  [AHS_TF_CHARGE_W-1:0] charge_q;
    reg  [    AHS_TF_WT_W-1:0] wt_q;
    reg  [   AHS_TF_WIN_W-1:0] wp_in_q;
    reg  [   AHS_TF_WIN_W-1:0] wz_in_q;
    reg  [   AHS_TF_WIN_W-1:0] wp_out_q;
    reg  [   AHS_TF_WIN_W-1:0] wz_out_q;
    reg  [   AHS_TF_CUT_W-1:0] kappa_max_q;
    reg  [   AHS_TF_CUT_W-1:0] dz_max_q;
    reg  [  AHS_TF_CAND_W-1:0] cand_max_q;
    reg  [   AHS_TF_WIN_W-1:0] wp_pair_q;
    reg  [   AHS_TF_WIN_W-1:0] wz_pair_q;
    reg  [ AHS_TF_RATIO_W-1:0] ratio_phi_q;
    reg  [ AHS_TF_RATIO_W-1:0] ratio_z_q;
    wire [          REG_W-1:0] strobe_bits;
    wire [          REG_W-1:0] write_bits;
    wire [          REG_W-1:0] ctrl_merged;
    wire [          REG_W-1:0] wt_merged;
    wire [          REG_W-1:0] cand_merged;
    wire [   AHS_TF_WIN_W-1:0] wp_in_merged;
    wire [   AHS_TF_WIN_W-1:0] wz_in_merged;
    wire [   AHS_TF_WIN_W-1:0] wp_out_merged;
    wire [   AHS_TF_WIN_W-1:0] wz_out_merged;
    wire [   AHS_TF_WIN_W-1:0] wp_pair_merged;
    wire [   AHS_TF_WIN_W-1:0] wz_pair_merged;
    wire [ AHS_TF_RATIO_W-1:0] ratio_phi_merged;
    wire [ AHS_TF_RATIO_W-1:0] ratio_z_merged;
    wire [   AHS_TF_CUT_W-1:0] kappa_merged;
    wire [   AHS_TF_CUT_W-1:0] dz_merged;
    wire [          REG_W-1:0] ctrl_value;
    wire [          REG_W-1:0] wt_value;
    wire [          REG_W-1:0] cand_value;
    wire [               11:0] write_addr;

    assign write_addr = {access_addr, 2'b00};
    assign strobe_bits = {
        {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
    };
    assign write_bits = apb_pwdata & strobe_bits;

    assign ctrl_value = {{(REG_W - 3) {1'b0}}, charge_q, enable_q};
    assign wt_value = {{(REG_W - AHS_TF_WT_W) {1'b0}}, wt_q};
    assign cand_value = {{(REG_W - AHS_TF_CAND_W) {1'b0}}, cand_max_q};

    assign ctrl_merged = (ctrl_value & ~strobe_bits) | write_bits;
    assign wt_merged = (wt_value & ~strobe_bits) | write_bits;
    assign cand_merged = (cand_value & ~strobe_bits) | write_bits;
    assign wp_in_merged = (wp_in_q & ~strobe_bits[15:0]) | write_bits[15:0];
    assign wz_in_merged = (wz_in_q & ~strobe_bits[15:0]) | write_bits[15:0];
    assign wp_out_merged = (wp_out_q & ~strobe_bits[15:0]) | write_bits[15:0];
    assign wz_out_merged = (wz_out_q & ~strobe_bits[15:0]) | write_bits[15:0];
    assign wp_pair_merged = (wp_pair_q & ~strobe_bits[15:0]) | write_bits[15:0];
    assign wz_pair_merged = (wz_pair_q & ~strobe_bits[15:0]) | write_bits[15:0];
    assign ratio_phi_merged = (ratio_phi_q & ~strobe_bits[15:0]) | write_bits[15:0];
    assign ratio_z_merged = (ratio_z_q & ~strobe_bits[15:0]) | write_bits[15:0];
    assign kappa_merged = (kappa_max_q & ~strobe_bits) | write_bits;
    assign dz_merged = (dz_max_q & ~strobe_bits) | write_bits;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            enable_q    <= 1'b0;
            charge_q    <= AHS_TF_CHARGE_ANY;
            wt_q        <= AHS_TF_WT_RESET;
            wp_in_q     <= AHS_TF_WP_IN_RESET;
            wz_in_q     <= AHS_TF_WZ_IN_RESET;
            wp_out_q    <= AHS_TF_WP_OUT_RESET;
            wz_out_q    <= AHS_TF_WZ_OUT_RESET;
            kappa_max_q <= AHS_TF_KAPPA_MAX_RESET;
            dz_max_q    <= AHS_TF_DZ_MAX_RESET;
            cand_max_q  <= AHS_TF_CAND_MAX_RESET;
            wp_pair_q   <= AHS_TF_WP_PAIR_RESET;
            wz_pair_q   <= AHS_TF_WZ_PAIR_RESET;
            ratio_phi_q <= AHS_TF_RATIO_RESET;
            ratio_z_q   <= AHS_TF_RATIO_RESET;
        end else if (reg_write) begin
            case (write_addr)
                AHS_TF_REG_CTRL: begin
                    enable_q <= ctrl_merged[0];
                    charge_q <= ctrl_merged[2:1];
                end
                AHS_TF_REG_WT: begin
                    wt_q <= (wt_merged[AHS_TF_WT_W-1:0] > WT_MAX) ? WT_MAX : wt_merged[AHS_TF_WT_W-1:0];
                end
                AHS_TF_REG_WP_IN: wp_in_q <= wp_in_merged;
                AHS_TF_REG_WZ_IN: wz_in_q <= wz_in_merged;
                AHS_TF_REG_WP_OUT: wp_out_q <= wp_out_merged;
                AHS_TF_REG_WZ_OUT: wz_out_q <= wz_out_merged;
                AHS_TF_REG_KAPPA_MAX: kappa_max_q <= kappa_merged;
                AHS_TF_REG_DZ_MAX: dz_max_q <= dz_merged;
                AHS_TF_REG_CAND_MAX: begin
                    cand_max_q <= (cand_merged[AHS_TF_CAND_W-1:0] < CAND_MIN) ? CAND_MIN :
                        cand_merged[AHS_TF_CAND_W-1:0];
                end
                AHS_TF_REG_WP_PAIR: wp_pair_q <= wp_pair_merged;
                AHS_TF_REG_WZ_PAIR: wz_pair_q <= wz_pair_merged;
                AHS_TF_REG_RATIO_PHI: ratio_phi_q <= ratio_phi_merged;
                AHS_TF_REG_RATIO_Z: ratio_z_q <= ratio_z_merged;
                default: begin
                end
            endcase
        end
    end

    assign cfg_enable    = enable_q;
    assign cfg_charge    = charge_q;
    assign cfg_wt        = wt_q;
    assign cfg_wp_in     = wp_in_q;
    assign cfg_wz_in     = wz_in_q;
    assign cfg_wp_out    = wp_out_q;
    assign cfg_wz_out    = wz_out_q;
    assign cfg_kappa_max = kappa_max_q;
    assign cfg_dz_max    = dz_max_q;
    assign cfg_cand_max  = cand_max_q;
    assign cfg_wp_pair   = wp_pair_q;
    assign cfg_wz_pair   = wz_pair_q;
    assign cfg_ratio_phi = ratio_phi_q;
    assign cfg_ratio_z   = ratio_z_q;

    // ------------------------------------------------------------------------
    // Geometry table access
    // ------------------------------------------------------------------------
    assign geo_wr_en     = reg_write && (access_addr[11:9] == AHS_TF_REG_GEOMETRY[11:9]);
    assign geo_wr_link   = access_addr[8:5];
    assign geo_wr_index  = access_addr[4:2];
    assign geo_wr_data   = apb_pwdata;
    assign geo_wr_strb   = apb_pstrb;
    assign geo_rd_link   = access_addr[8:5];
    assign geo_rd_index  = access_addr[4:2];

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    // Increments and clears are registered together, so a clear still
    // meets the events of its own clock and restarts the counter at them.
    reg  [COUNTERS*INC_W-1:0] increment_q;
    reg  [      COUNTERS-1:0] clear_q;
    reg  [COUNTERS*REG_W-1:0] count_q;
    wire [COUNTERS*INC_W-1:0] increment;
    wire [         INC_W-1:0] taken_sum;
    wire [         INC_W-1:0] drop_sum;
    wire [         INC_W-1:0] hits_sum;
    wire                      counter_write;

    function [INC_W-1:0] widen;
        input [AHS_TF_CNT_W-1:0] value;
        begin
            widen = {{(INC_W - AHS_TF_CNT_W) {1'b0}}, value};
        end
    endfunction

    function [INC_W-1:0] flag;
        input value;
        begin
            flag = {{(INC_W - 1) {1'b0}}, value};
        end
    endfunction

    assign taken_sum = {{(INC_W - AHS_TF_TAKEN_W) {1'b0}}, st_commit_taken[0+:AHS_TF_TAKEN_W]} +
        {{(INC_W - AHS_TF_TAKEN_W) {1'b0}}, st_commit_taken[AHS_TF_TAKEN_W+:AHS_TF_TAKEN_W]} +
        {{(INC_W - AHS_TF_TAKEN_W) {1'b0}}, st_commit_taken[2*AHS_TF_TAKEN_W+:AHS_TF_TAKEN_W]};
    assign drop_sum = widen(
        st_commit_drop[0+:AHS_TF_CNT_W]
    ) + widen(
        st_commit_drop[AHS_TF_CNT_W+:AHS_TF_CNT_W]
    ) + widen(
        st_commit_drop[2*AHS_TF_CNT_W+:AHS_TF_CNT_W]
    );
    assign hits_sum = taken_sum + drop_sum + widen(st_commit_unused);

    assign increment[AHS_TF_CNT_SLICES*INC_W+:INC_W] = flag(rx_commit);
    assign increment[AHS_TF_CNT_HITS*INC_W+:INC_W] = st_commit ? hits_sum : {INC_W{1'b0}};
    assign increment[AHS_TF_CNT_FMT_ORDER*INC_W+:INC_W] = flag(rx_fmt_error[AHS_TF_FMT_ORDER]);
    assign increment[AHS_TF_CNT_FMT_MARKER*INC_W+:INC_W] = flag(rx_fmt_error[AHS_TF_FMT_MARKER]);
    assign increment[AHS_TF_CNT_FMT_COUNT*INC_W+:INC_W] = flag(rx_fmt_error[AHS_TF_FMT_COUNT]);
    assign increment[AHS_TF_CNT_FMT_KEEP*INC_W+:INC_W] = flag(rx_fmt_error[AHS_TF_FMT_KEEP]);
    assign increment[AHS_TF_CNT_FMT_LAST*INC_W+:INC_W] = flag(rx_fmt_error[AHS_TF_FMT_LAST]);
    assign increment[AHS_TF_CNT_FMT_MATCH*INC_W+:INC_W] = flag(rx_fmt_error[AHS_TF_FMT_MATCH]);
    assign increment[AHS_TF_CNT_UNUSED*INC_W+:INC_W] = st_commit ? widen(
        st_commit_unused
    ) : {INC_W{1'b0}};
    assign increment[AHS_TF_CNT_DROP_IN*INC_W+:INC_W] = st_commit ? widen(
        st_commit_drop[0+:AHS_TF_CNT_W]
    ) : {INC_W{1'b0}};
    assign increment[AHS_TF_CNT_DROP_MID*INC_W+:INC_W] = st_commit ? widen(
        st_commit_drop[AHS_TF_CNT_W+:AHS_TF_CNT_W]
    ) : {INC_W{1'b0}};
    assign increment[AHS_TF_CNT_DROP_OUT*INC_W+:INC_W] = st_commit ? widen(
        st_commit_drop[2*AHS_TF_CNT_W+:AHS_TF_CNT_W]
    ) : {INC_W{1'b0}};
    assign increment[AHS_TF_CNT_SEEDS*INC_W+:INC_W] = flag(ev_seed);
    assign increment[AHS_TF_CNT_CANDS*INC_W+:INC_W] = flag(ev_cand);
    assign increment[AHS_TF_CNT_CAP*INC_W+:INC_W] = widen(ev_cap_drops);
    assign increment[AHS_TF_CNT_REJ_KAPPA*INC_W+:INC_W] = flag(ev_reject[AHS_TF_REJ_KAPPA]);
    assign increment[AHS_TF_CNT_REJ_DZ*INC_W+:INC_W] = flag(ev_reject[AHS_TF_REJ_DZ]);
    assign increment[AHS_TF_CNT_REJ_CHARGE*INC_W+:INC_W] = flag(ev_reject[AHS_TF_REJ_CHARGE]);
    assign increment[AHS_TF_CNT_TRACKS*INC_W+:INC_W] = flag(ev_track);
    assign increment[AHS_TF_CNT_TAKEN*INC_W+:INC_W] = st_commit ? taken_sum : {INC_W{1'b0}};
    assign increment[AHS_TF_CNT_CUT*INC_W+:INC_W] = widen(ev_cut_pairs);

    // A write of any value, with any strobes, clears a counter.
    assign counter_write = reg_write && (access_addr[11:8] == 4'd0) &&
        (access_addr[7:2] >= AHS_TF_REG_COUNTERS[7:2]);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            increment_q <= {(COUNTERS * INC_W) {1'b0}};
            clear_q     <= {COUNTERS{1'b0}};
        end else begin
            increment_q <= increment;
            clear_q     <= {COUNTERS{1'b0}};
            if (counter_write) begin
                clear_q[access_addr[6:2]-AHS_TF_REG_COUNTERS[6:2]] <= 1'b1;
            end
        end
    end

    genvar counter;
    generate
        for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    count_q[counter*REG_W+:REG_W] <= {REG_W{1'b0}};
                end else if (clear_q[counter]) begin
                    count_q[counter*REG_W+:REG_W] <= {
                        {(REG_W - INC_W) {1'b0}}, increment_q[counter*INC_W+:INC_W]
                    };
                end else begin
                    count_q[counter*REG_W+:REG_W] <= add_saturate(
                        count_q[counter*REG_W+:REG_W], increment_q[counter*INC_W+:INC_W]);
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Read multiplexer
    // ------------------------------------------------------------------------
    reg     [  REG_W-1:0] global_value;
    reg     [  REG_W-1:0] counter_value;
    wire    [INDEX_W-1:0] counter_index;

    integer               index;

    assign counter_index = access_addr[6:2] - AHS_TF_REG_COUNTERS[6:2];

    always @(*) begin
        global_value = {REG_W{1'b0}};
        case (write_addr)
            AHS_TF_REG_ID:        global_value = AHS_TF_ID_VALUE;
            AHS_TF_REG_BUILD:     global_value = BUILD_VALUE;
            AHS_TF_REG_CTRL:      global_value = ctrl_value;
            AHS_TF_REG_STATUS: begin
                global_value[AHS_TF_STATUS_IDLE_BIT] = status_idle;
                global_value[AHS_TF_STATUS_HELD_BIT] = rx_held;
                global_value[AHS_TF_STATUS_SLOTS_LSB+:AHS_TF_STATUS_SLOTS_W] = st_slot_state;
            end
            AHS_TF_REG_WT:        global_value = wt_value;
            AHS_TF_REG_WP_IN:     global_value[AHS_TF_WIN_W-1:0] = wp_in_q;
            AHS_TF_REG_WZ_IN:     global_value[AHS_TF_WIN_W-1:0] = wz_in_q;
            AHS_TF_REG_WP_OUT:    global_value[AHS_TF_WIN_W-1:0] = wp_out_q;
            AHS_TF_REG_WZ_OUT:    global_value[AHS_TF_WIN_W-1:0] = wz_out_q;
            AHS_TF_REG_KAPPA_MAX: global_value = kappa_max_q;
            AHS_TF_REG_DZ_MAX:    global_value = dz_max_q;
            AHS_TF_REG_CAND_MAX:  global_value = cand_value;
            AHS_TF_REG_WP_PAIR:   global_value[AHS_TF_WIN_W-1:0] = wp_pair_q;
            AHS_TF_REG_WZ_PAIR:   global_value[AHS_TF_WIN_W-1:0] = wz_pair_q;
            AHS_TF_REG_RATIO_PHI: global_value[AHS_TF_RATIO_W-1:0] = ratio_phi_q;
            AHS_TF_REG_RATIO_Z:   global_value[AHS_TF_RATIO_W-1:0] = ratio_z_q;
            default:              global_value = {REG_W{1'b0}};
        endcase
    end

    always @(*) begin
        counter_value = {REG_W{1'b0}};
        for (index = 0; index < COUNTERS; index = index + 1) begin
            if (counter_index == index[INDEX_W-1:0]) begin
                counter_value = count_q[index*REG_W+:REG_W];
            end
        end
    end

    always @(*) begin
        if (access_addr[11:9] == AHS_TF_REG_GEOMETRY[11:9]) begin
            read_value = geo_rd_data;
        end else if (access_addr[7:6] != 2'b00) begin
            read_value = counter_value;
        end else begin
            read_value = global_value;
        end
    end

    // ------------------------------------------------------------------------
    // Unused inputs
    // ------------------------------------------------------------------------
    // PPROT is ignored and PADDR[1:0] addresses bytes within a word. The
    // sequencer's remote path is not used here.
    wire unused_inputs = ^{apb_pprot, apb_paddr[1:0], ctrl_merged[REG_W-1:3], wt_merged[REG_W-1:AHS_TF_WT_W],
                           cand_merged[REG_W-1:AHS_TF_CAND_W]};
    wire unused_access = ^{access_write, access_ok, remote_start, apb_state};

endmodule
