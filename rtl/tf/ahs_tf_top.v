// ============================================================================
// ahs_tf_top.v : triplet track finder and fitter top level
// ============================================================================
module ahs_tf_top #(
    parameter LINKS     = 12,
    parameter H         = 32,
    parameter OUT_DEPTH = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    // slices in
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [255:0] s_axis_tdata,
    input  wire [ 31:0] s_axis_tkeep,
    input  wire         s_axis_tlast,
    input  wire [  1:0] s_axis_tuser,
    // track packets out
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [255:0] m_axis_tdata,
    output wire [ 31:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire [  1:0] m_axis_tuser,
    // APB4
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [ 11:0] apb_paddr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    input  wire [  2:0] apb_pprot,
    output wire [ 31:0] apb_prdata,
    output wire         apb_pready,
    output wire         apb_pslverr
);

    `include "ahs_tf_defs.vh"

    localparam HIT_LANES = 2;

    // =========================================================================
    // Reset
    // =========================================================================
    wire rst_sync_n;

    ahs_reset_sync u_reset_sync (
        .clk      (clk),
        .rst_raw_n(rst_n),
        .rst_n    (rst_sync_n)
    );

    // =========================================================================
    // Nets between units
    // =========================================================================
    // settings
    wire                                cfg_enable;
    wire [         AHS_TF_CHARGE_W-1:0] cfg_charge;
    wire [             AHS_TF_WT_W-1:0] cfg_wt;
    wire [            AHS_TF_WIN_W-1:0] cfg_wp_in;
    wire [            AHS_TF_WIN_W-1:0] cfg_wz_in;
    wire [            AHS_TF_WIN_W-1:0] cfg_wp_out;
    wire [            AHS_TF_WIN_W-1:0] cfg_wz_out;
    wire [            AHS_TF_CUT_W-1:0] cfg_kappa_max;
    wire [            AHS_TF_CUT_W-1:0] cfg_dz_max;
    wire [           AHS_TF_CAND_W-1:0] cfg_cand_max;
    wire [            AHS_TF_WIN_W-1:0] cfg_wp_pair;
    wire [            AHS_TF_WIN_W-1:0] cfg_wz_pair;
    wire [          AHS_TF_RATIO_W-1:0] cfg_ratio_phi;
    wire [          AHS_TF_RATIO_W-1:0] cfg_ratio_z;

    // geometry table access
    wire                                geo_wr_en;
    wire [           AHS_TF_LINK_W-1:0] geo_wr_link;
    wire [                         2:0] geo_wr_index;
    wire [                        31:0] geo_wr_data;
    wire [                         3:0] geo_wr_strb;
    wire [           AHS_TF_LINK_W-1:0] geo_rd_link;
    wire [                         2:0] geo_rd_index;
    wire [                        31:0] geo_rd_data;

    // receiver to geometry
    wire [               HIT_LANES-1:0] rx_hit_valid;
    wire [ HIT_LANES*AHS_TF_WORD_W-1:0] rx_hit_word;
    wire                                rx_start;
    wire [          AHS_TF_EPOCH_W-1:0] rx_start_epoch;
    wire [         AHS_TF_BUCKET_W-1:0] rx_start_bucket;
    wire [           AHS_TF_SKIP_W-1:0] rx_start_skipped;
    wire [            AHS_TF_SEQ_W-1:0] rx_start_seq;
    wire                                rx_start_adjacent;
    wire                                rx_commit;
    wire                                rx_commit_lost;
    wire                                rx_discard;
    wire [        AHS_TF_FMT_KINDS-1:0] rx_fmt_error;
    wire                                rx_idle;
    wire                                rx_held;

    // geometry to store
    wire [               HIT_LANES-1:0] gh_valid;
    wire [HIT_LANES*AHS_TF_LAYER_W-1:0] gh_layer;
    wire [HIT_LANES*AHS_TF_COORD_W-1:0] gh_x;
    wire [HIT_LANES*AHS_TF_COORD_W-1:0] gh_y;
    wire [HIT_LANES*AHS_TF_COORD_W-1:0] gh_z;
    wire [  HIT_LANES*AHS_TF_PHI_W-1:0] gh_phi;
    wire [ HIT_LANES*AHS_TF_WORD_W-1:0] gh_word;
    wire [               HIT_LANES-1:0] gh_unused;
    wire                                gs_start;
    wire [          AHS_TF_EPOCH_W-1:0] gs_start_epoch;
    wire [         AHS_TF_BUCKET_W-1:0] gs_start_bucket;
    wire [           AHS_TF_SKIP_W-1:0] gs_start_skipped;
    wire [            AHS_TF_SEQ_W-1:0] gs_start_seq;
    wire                                gs_start_adjacent;
    wire                                gs_commit;
    wire                                gs_commit_lost;
    wire                                gs_discard;

    // store to receiver and registers
    wire [                         2:0] st_slots_free;
    wire                                st_commit;
    wire [        3*AHS_TF_TAKEN_W-1:0] st_commit_taken;
    wire [          3*AHS_TF_CNT_W-1:0] st_commit_drop;
    wire [            AHS_TF_CNT_W-1:0] st_commit_unused;
    wire [                         7:0] st_slot_state;
    wire                                core_idle;

    // enumerator events
    wire                                ev_seed;
    wire                                ev_cand;
    wire [            AHS_TF_CNT_W-1:0] ev_cap_drops;
    wire [            AHS_TF_CNT_W-1:0] ev_cut_pairs;

    // enumerator and store to fit
    wire                                fi_valid;
    wire [                         1:0] fi_kind;
    wire [         3*AHS_TF_WORD_W-1:0] fi_word;
    wire [                         2:0] fi_prev;
    wire [        3*AHS_TF_COORD_W-1:0] fi_x;
    wire [        3*AHS_TF_COORD_W-1:0] fi_y;
    wire [        3*AHS_TF_COORD_W-1:0] fi_z;
    wire [           AHS_TF_STEP_W-1:0] fi_step;

    // fit to output
    wire                                fo_valid;
    wire [                         1:0] fo_kind;
    wire [         3*AHS_TF_WORD_W-1:0] fo_word;
    wire [                         2:0] fo_prev;
    wire [            AHS_TF_FIT_W-1:0] fo_kappa;
    wire [            AHS_TF_FIT_W-1:0] fo_tanl;
    wire [            AHS_TF_FIT_W-1:0] fo_dz;
    wire [           AHS_TF_STEP_W-1:0] fo_step;
    wire                                fit_credit;
    wire [       AHS_TF_REJ_CAUSES-1:0] ev_reject;
    wire                                ev_track;
    wire                                fit_idle;

    // output to enumerator
    wire                                out_credit;

    // =========================================================================
    // Slice receiver
    // =========================================================================
    ahs_tf_slice_rx u_slice_rx (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .s_axis_tvalid    (s_axis_tvalid),
        .s_axis_tready    (s_axis_tready),
        .s_axis_tdata     (s_axis_tdata),
        .s_axis_tkeep     (s_axis_tkeep),
        .s_axis_tlast     (s_axis_tlast),
        .s_axis_tuser     (s_axis_tuser),
        .cfg_enable       (cfg_enable),
        .st_slots_free    (st_slots_free),
        .rx_hit_valid     (rx_hit_valid),
        .rx_hit_word      (rx_hit_word),
        .rx_start         (rx_start),
        .rx_start_epoch   (rx_start_epoch),
        .rx_start_bucket  (rx_start_bucket),
        .rx_start_skipped (rx_start_skipped),
        .rx_start_seq     (rx_start_seq),
        .rx_start_adjacent(rx_start_adjacent),
        .rx_commit        (rx_commit),
        .rx_commit_lost   (rx_commit_lost),
        .rx_discard       (rx_discard),
        .rx_fmt_error     (rx_fmt_error),
        .rx_idle          (rx_idle),
        .rx_held          (rx_held)
    );

    // =========================================================================
    // Geometry lanes
    // =========================================================================
    ahs_tf_geom #(
        .LINKS(LINKS)
    ) u_geom (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .geo_wr_en        (geo_wr_en),
        .geo_wr_link      (geo_wr_link),
        .geo_wr_index     (geo_wr_index),
        .geo_wr_data      (geo_wr_data),
        .geo_wr_strb      (geo_wr_strb),
        .geo_rd_link      (geo_rd_link),
        .geo_rd_index     (geo_rd_index),
        .geo_rd_data      (geo_rd_data),
        .rx_hit_valid     (rx_hit_valid),
        .rx_hit_word      (rx_hit_word),
        .rx_start         (rx_start),
        .rx_start_epoch   (rx_start_epoch),
        .rx_start_bucket  (rx_start_bucket),
        .rx_start_skipped (rx_start_skipped),
        .rx_start_seq     (rx_start_seq),
        .rx_start_adjacent(rx_start_adjacent),
        .rx_commit        (rx_commit),
        .rx_commit_lost   (rx_commit_lost),
        .rx_discard       (rx_discard),
        .gh_valid         (gh_valid),
        .gh_layer         (gh_layer),
        .gh_x             (gh_x),
        .gh_y             (gh_y),
        .gh_z             (gh_z),
        .gh_phi           (gh_phi),
        .gh_word          (gh_word),
        .gh_unused        (gh_unused),
        .gs_start         (gs_start),
        .gs_start_epoch   (gs_start_epoch),
        .gs_start_bucket  (gs_start_bucket),
        .gs_start_skipped (gs_start_skipped),
        .gs_start_seq     (gs_start_seq),
        .gs_start_adjacent(gs_start_adjacent),
        .gs_commit        (gs_commit),
        .gs_commit_lost   (gs_commit_lost),
        .gs_discard       (gs_discard)
    );

    // =========================================================================
    // Hit store, seed scan and pair enumerator
    // =========================================================================
    // CORE-BEGIN: store, scan and enumerator instances and the nets between
    // them. The ports above and below this block are fixed.
    localparam INDEX_W = $clog2(H);
    localparam FILL_W = INDEX_W + 1;

    // step queue
    wire                          sq_valid;
    wire [                   1:0] sq_slot;
    wire [                   1:0] sq_prev_slot;
    wire                          sq_adjacent;
    wire [            FILL_W-1:0] sq_seeds_prev;
    wire [            FILL_W-1:0] sq_seeds_cur;
    wire                          sq_take;

    // window fields
    wire [  4*H*AHS_TF_PHI_W-1:0] win_in_phi;
    wire [4*H*AHS_TF_COORD_W-1:0] win_in_z;
    wire [ 4*H*AHS_TF_TICK_W-1:0] win_in_tick;
    wire [               4*H-1:0] win_in_valid;
    wire [  4*H*AHS_TF_PHI_W-1:0] win_mid_phi;
    wire [4*H*AHS_TF_COORD_W-1:0] win_mid_z;
    wire [ 4*H*AHS_TF_TICK_W-1:0] win_mid_tick;
    wire [               4*H-1:0] win_mid_valid;
    wire [  4*H*AHS_TF_PHI_W-1:0] win_out_phi;
    wire [4*H*AHS_TF_COORD_W-1:0] win_out_z;
    wire [ 4*H*AHS_TF_TICK_W-1:0] win_out_tick;
    wire [               4*H-1:0] win_out_valid;

    // seed records
    wire                          sr_valid;
    wire [                   1:0] sr_kind;
    wire [                   1:0] sr_cur_slot;
    wire [                   1:0] sr_prev_slot;
    wire                          sr_seed_prev;
    wire [           INDEX_W-1:0] sr_seed_index;
    wire [               2*H-1:0] sr_inner;
    wire [               2*H-1:0] sr_outer;
    wire [               2*H-1:0] sr_first_outer;
    wire [     AHS_TF_CAND_W-1:0] sr_count;
    wire [            FILL_W-1:0] sr_inner_prev_count;
    wire [            FILL_W-1:0] sr_inner_cur_count;
    wire [            FILL_W-1:0] sr_outer_prev_count;
    wire [            FILL_W-1:0] sr_outer_cur_count;
    wire [      AHS_TF_CNT_W-1:0] sr_seeds;
    wire                          sr_pop;
    wire                          scan_idle;

    // entry and record reads, step end
    wire [               3*2-1:0] rd_slot;
    wire [         3*INDEX_W-1:0] rd_index;
    wire [  3*AHS_TF_COORD_W-1:0] rd_x;
    wire [  3*AHS_TF_COORD_W-1:0] rd_y;
    wire [  3*AHS_TF_COORD_W-1:0] rd_z;
    wire [   3*AHS_TF_WORD_W-1:0] rd_word;
    wire [                   1:0] rec_slot;
    wire [    AHS_TF_EPOCH_W-1:0] rec_epoch;
    wire [   AHS_TF_BUCKET_W-1:0] rec_bucket;
    wire [     AHS_TF_SKIP_W-1:0] rec_skipped;
    wire [      AHS_TF_SEQ_W-1:0] rec_seq;
    wire                          rec_adjacent;
    wire                          rec_lost;
    wire [  3*AHS_TF_TAKEN_W-1:0] rec_taken;
    wire [    3*AHS_TF_CNT_W-1:0] rec_drop;
    wire [      AHS_TF_CNT_W-1:0] rec_unused;
    wire                          sd_valid;
    wire [                   1:0] sd_slot;
    wire                          enum_idle;

    ahs_tf_hit_store #(
        .H(H)
    ) u_hit_store (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .gh_valid         (gh_valid),
        .gh_layer         (gh_layer),
        .gh_x             (gh_x),
        .gh_y             (gh_y),
        .gh_z             (gh_z),
        .gh_phi           (gh_phi),
        .gh_word          (gh_word),
        .gh_unused        (gh_unused),
        .gs_start         (gs_start),
        .gs_start_epoch   (gs_start_epoch),
        .gs_start_bucket  (gs_start_bucket),
        .gs_start_skipped (gs_start_skipped),
        .gs_start_seq     (gs_start_seq),
        .gs_start_adjacent(gs_start_adjacent),
        .gs_commit        (gs_commit),
        .gs_commit_lost   (gs_commit_lost),
        .gs_discard       (gs_discard),
        .rx_idle          (rx_idle),
        .st_slots_free    (st_slots_free),
        .st_commit        (st_commit),
        .st_commit_taken  (st_commit_taken),
        .st_commit_drop   (st_commit_drop),
        .st_commit_unused (st_commit_unused),
        .st_slot_state    (st_slot_state),
        .core_idle        (core_idle),
        .sq_valid         (sq_valid),
        .sq_slot          (sq_slot),
        .sq_prev_slot     (sq_prev_slot),
        .sq_adjacent      (sq_adjacent),
        .sq_seeds_prev    (sq_seeds_prev),
        .sq_seeds_cur     (sq_seeds_cur),
        .sq_take          (sq_take),
        .win_in_phi       (win_in_phi),
        .win_in_z         (win_in_z),
        .win_in_tick      (win_in_tick),
        .win_in_valid     (win_in_valid),
        .win_mid_phi      (win_mid_phi),
        .win_mid_z        (win_mid_z),
        .win_mid_tick     (win_mid_tick),
        .win_mid_valid    (win_mid_valid),
        .win_out_phi      (win_out_phi),
        .win_out_z        (win_out_z),
        .win_out_tick     (win_out_tick),
        .win_out_valid    (win_out_valid),
        .sd_valid         (sd_valid),
        .sd_slot          (sd_slot),
        .scan_idle        (scan_idle),
        .enum_idle        (enum_idle),
        .rd_slot          (rd_slot),
        .rd_index         (rd_index),
        .rd_x             (rd_x),
        .rd_y             (rd_y),
        .rd_z             (rd_z),
        .rd_word          (rd_word),
        .rec_slot         (rec_slot),
        .rec_epoch        (rec_epoch),
        .rec_bucket       (rec_bucket),
        .rec_skipped      (rec_skipped),
        .rec_seq          (rec_seq),
        .rec_adjacent     (rec_adjacent),
        .rec_lost         (rec_lost),
        .rec_taken        (rec_taken),
        .rec_drop         (rec_drop),
        .rec_unused       (rec_unused)
    );

    ahs_tf_seed_scan #(
        .H(H)
    ) u_seed_scan (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .cfg_wt             (cfg_wt),
        .cfg_wp_in          (cfg_wp_in),
        .cfg_wz_in          (cfg_wz_in),
        .cfg_wp_out         (cfg_wp_out),
        .cfg_wz_out         (cfg_wz_out),
        .cfg_cand_max       (cfg_cand_max),
        .cfg_wp_pair        (cfg_wp_pair),
        .cfg_wz_pair        (cfg_wz_pair),
        .sq_valid           (sq_valid),
        .sq_slot            (sq_slot),
        .sq_prev_slot       (sq_prev_slot),
        .sq_adjacent        (sq_adjacent),
        .sq_seeds_prev      (sq_seeds_prev),
        .sq_seeds_cur       (sq_seeds_cur),
        .sq_take            (sq_take),
        .win_in_phi         (win_in_phi),
        .win_in_z           (win_in_z),
        .win_in_tick        (win_in_tick),
        .win_in_valid       (win_in_valid),
        .win_mid_phi        (win_mid_phi),
        .win_mid_z          (win_mid_z),
        .win_mid_tick       (win_mid_tick),
        .win_mid_valid      (win_mid_valid),
        .win_out_phi        (win_out_phi),
        .win_out_z          (win_out_z),
        .win_out_tick       (win_out_tick),
        .win_out_valid      (win_out_valid),
        .sr_valid           (sr_valid),
        .sr_kind            (sr_kind),
        .sr_cur_slot        (sr_cur_slot),
        .sr_prev_slot       (sr_prev_slot),
        .sr_seed_prev       (sr_seed_prev),
        .sr_seed_index      (sr_seed_index),
        .sr_inner           (sr_inner),
        .sr_outer           (sr_outer),
        .sr_first_outer     (sr_first_outer),
        .sr_count           (sr_count),
        .sr_inner_prev_count(sr_inner_prev_count),
        .sr_inner_cur_count (sr_inner_cur_count),
        .sr_outer_prev_count(sr_outer_prev_count),
        .sr_outer_cur_count (sr_outer_cur_count),
        .sr_seeds           (sr_seeds),
        .sr_pop             (sr_pop),
        .ev_seed            (ev_seed),
        .scan_idle          (scan_idle)
    );

    ahs_tf_pair_enum #(
        .H        (H),
        .OUT_DEPTH(OUT_DEPTH)
    ) u_pair_enum (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .cfg_charge         (cfg_charge),
        .cfg_kappa_max      (cfg_kappa_max),
        .cfg_dz_max         (cfg_dz_max),
        .cfg_ratio_phi      (cfg_ratio_phi),
        .cfg_ratio_z        (cfg_ratio_z),
        .win_in_phi         (win_in_phi),
        .win_in_z           (win_in_z),
        .win_mid_phi        (win_mid_phi),
        .win_mid_z          (win_mid_z),
        .win_out_phi        (win_out_phi),
        .win_out_z          (win_out_z),
        .sr_valid           (sr_valid),
        .sr_kind            (sr_kind),
        .sr_cur_slot        (sr_cur_slot),
        .sr_prev_slot       (sr_prev_slot),
        .sr_seed_prev       (sr_seed_prev),
        .sr_seed_index      (sr_seed_index),
        .sr_inner           (sr_inner),
        .sr_outer           (sr_outer),
        .sr_first_outer     (sr_first_outer),
        .sr_count           (sr_count),
        .sr_inner_prev_count(sr_inner_prev_count),
        .sr_inner_cur_count (sr_inner_cur_count),
        .sr_outer_prev_count(sr_outer_prev_count),
        .sr_outer_cur_count (sr_outer_cur_count),
        .sr_seeds           (sr_seeds),
        .sr_pop             (sr_pop),
        .fit_credit         (fit_credit),
        .out_credit         (out_credit),
        .rd_slot            (rd_slot),
        .rd_index           (rd_index),
        .rd_x               (rd_x),
        .rd_y               (rd_y),
        .rd_z               (rd_z),
        .rd_word            (rd_word),
        .rec_slot           (rec_slot),
        .rec_epoch          (rec_epoch),
        .rec_bucket         (rec_bucket),
        .rec_skipped        (rec_skipped),
        .rec_seq            (rec_seq),
        .rec_adjacent       (rec_adjacent),
        .rec_lost           (rec_lost),
        .rec_taken          (rec_taken),
        .rec_drop           (rec_drop),
        .rec_unused         (rec_unused),
        .sd_valid           (sd_valid),
        .sd_slot            (sd_slot),
        .fi_valid           (fi_valid),
        .fi_kind            (fi_kind),
        .fi_word            (fi_word),
        .fi_prev            (fi_prev),
        .fi_x               (fi_x),
        .fi_y               (fi_y),
        .fi_z               (fi_z),
        .fi_step            (fi_step),
        .ev_cand            (ev_cand),
        .ev_cap_drops       (ev_cap_drops),
        .ev_cut_pairs       (ev_cut_pairs),
        .enum_idle          (enum_idle)
    );
    // CORE-END

    // =========================================================================
    // Helix fit
    // =========================================================================
    ahs_tf_fit u_fit (
        .clk       (clk),
        .rst_n     (rst_sync_n),
        .fi_valid  (fi_valid),
        .fi_kind   (fi_kind),
        .fi_word   (fi_word),
        .fi_prev   (fi_prev),
        .fi_x      (fi_x),
        .fi_y      (fi_y),
        .fi_z      (fi_z),
        .fi_step   (fi_step),
        .fo_valid  (fo_valid),
        .fo_kind   (fo_kind),
        .fo_word   (fo_word),
        .fo_prev   (fo_prev),
        .fo_kappa  (fo_kappa),
        .fo_tanl   (fo_tanl),
        .fo_dz     (fo_dz),
        .fo_step   (fo_step),
        .fit_credit(fit_credit),
        .ev_reject (ev_reject),
        .ev_track  (ev_track),
        .fit_idle  (fit_idle)
    );

    // =========================================================================
    // Track packets
    // =========================================================================
    ahs_tf_track_out #(
        .OUT_DEPTH(OUT_DEPTH)
    ) u_track_out (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .fo_valid     (fo_valid),
        .fo_kind      (fo_kind),
        .fo_word      (fo_word),
        .fo_prev      (fo_prev),
        .fo_kappa     (fo_kappa),
        .fo_tanl      (fo_tanl),
        .fo_dz        (fo_dz),
        .fo_step      (fo_step),
        .out_credit   (out_credit),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser)
    );

    // =========================================================================
    // Registers and counters
    // =========================================================================
    ahs_tf_regs #(
        .LINKS    (LINKS),
        .H        (H),
        .OUT_DEPTH(OUT_DEPTH)
    ) u_regs (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .apb_psel        (apb_psel),
        .apb_penable     (apb_penable),
        .apb_pwrite      (apb_pwrite),
        .apb_paddr       (apb_paddr),
        .apb_pwdata      (apb_pwdata),
        .apb_pstrb       (apb_pstrb),
        .apb_pprot       (apb_pprot),
        .apb_prdata      (apb_prdata),
        .apb_pready      (apb_pready),
        .apb_pslverr     (apb_pslverr),
        .cfg_enable      (cfg_enable),
        .cfg_charge      (cfg_charge),
        .cfg_wt          (cfg_wt),
        .cfg_wp_in       (cfg_wp_in),
        .cfg_wz_in       (cfg_wz_in),
        .cfg_wp_out      (cfg_wp_out),
        .cfg_wz_out      (cfg_wz_out),
        .cfg_kappa_max   (cfg_kappa_max),
        .cfg_dz_max      (cfg_dz_max),
        .cfg_cand_max    (cfg_cand_max),
        .cfg_wp_pair     (cfg_wp_pair),
        .cfg_wz_pair     (cfg_wz_pair),
        .cfg_ratio_phi   (cfg_ratio_phi),
        .cfg_ratio_z     (cfg_ratio_z),
        .geo_wr_en       (geo_wr_en),
        .geo_wr_link     (geo_wr_link),
        .geo_wr_index    (geo_wr_index),
        .geo_wr_data     (geo_wr_data),
        .geo_wr_strb     (geo_wr_strb),
        .geo_rd_link     (geo_rd_link),
        .geo_rd_index    (geo_rd_index),
        .geo_rd_data     (geo_rd_data),
        .rx_idle         (rx_idle),
        .rx_held         (rx_held),
        .core_idle       (core_idle),
        .fit_idle        (fit_idle),
        .st_slot_state   (st_slot_state),
        .rx_commit       (rx_commit),
        .rx_fmt_error    (rx_fmt_error),
        .st_commit       (st_commit),
        .st_commit_taken (st_commit_taken),
        .st_commit_drop  (st_commit_drop),
        .st_commit_unused(st_commit_unused),
        .ev_seed         (ev_seed),
        .ev_cand         (ev_cand),
        .ev_cap_drops    (ev_cap_drops),
        .ev_cut_pairs    (ev_cut_pairs),
        .ev_reject       (ev_reject),
        .ev_track        (ev_track)
    );

endmodule
