// ============================================================================
// ahs_cdb_top.v : column-drain hit buffer with trigger matching
// ============================================================================
module ahs_cdb_top #(
    parameter PAIRS = 128,
    parameter DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,

    // run control
    input wire ts_reset,
    input wire trigger,

    // pixel matrix
    output wire [                                   11:0] ts_gray,
    input  wire [                              PAIRS-1:0] eoc_pending,
    output wire                                           eoc_read,
    output wire [((PAIRS > 1) ? $clog2(PAIRS) : 1) - 1:0] eoc_addr,
    input  wire                                           eoc_rvalid,
    input  wire [                                   31:0] eoc_rhit,
    input  wire                                           eoc_repoch,

    // output link
    output wire [7:0] link_data,
    output wire       link_k,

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
    output wire        apb_pslverr
);

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------
    wire block_rst_n;

    ahs_reset_sync u_reset_sync (
        .clk      (clk),
        .rst_raw_n(rst_n),
        .rst_n    (block_rst_n)
    );

    // ------------------------------------------------------------------------
    // Nets between the units
    // ------------------------------------------------------------------------
    // time base
    wire [     10:0] tick;
    wire             epoch;
    wire [     16:0] now;
    wire             ts_reset_event;

    // settings
    wire             cfg_enable;
    wire             cfg_mode;
    wire [      8:0] cfg_latency;
    wire [      5:0] cfg_window;
    wire [      9:0] cfg_decide_age;
    wire [     10:0] cfg_age_limit;
    wire [      4:0] cfg_frame_max;
    wire [     15:0] cfg_idle_frame;
    wire [PAIRS-1:0] cfg_pair_enable;
    wire             settings_clear;

    // reader to buffer
    wire             wr_valid;
    wire [     31:0] wr_hit;
    wire [     16:0] wr_birth;
    wire             buf_full;
    wire             rd_busy;

    // buffer to trigger unit and framer
    wire [     10:0] look_ts;
    wire             look_bit;
    wire             of_valid;
    wire [     31:0] of_hit;
    wire             of_room;
    wire [     12:0] buf_level;
    wire             buf_empty;
    wire             out_empty;

    // events
    wire             ev_read;
    wire             ev_empty;
    wire             ev_disabled;
    wire             ev_masked;
    wire             ev_old_epoch;
    wire             ev_late;
    wire             ev_overflow;
    wire             ev_discard;
    wire [      1:0] ev_expired;
    wire             ev_flush;
    wire [     12:0] flush_count;
    wire             ev_out_flush;
    wire [      5:0] out_flush_count;
    wire             ev_sent;
    wire             ev_frame;
    wire             ev_trigger;
    wire             ev_trigger_disabled;

    // ------------------------------------------------------------------------
    // Time base
    // ------------------------------------------------------------------------
    ahs_cdb_timebase u_timebase (
        .clk           (clk),
        .rst_n         (block_rst_n),
        .ts_reset      (ts_reset),
        .tick          (tick),
        .epoch         (epoch),
        .now           (now),
        .ts_reset_event(ts_reset_event),
        .ts_gray       (ts_gray)
    );

    // ------------------------------------------------------------------------
    // EoC reader
    // ------------------------------------------------------------------------
    ahs_cdb_eoc_read #(
        .PAIRS(PAIRS)
    ) u_eoc_read (
        .clk            (clk),
        .rst_n          (block_rst_n),
        .eoc_pending    (eoc_pending),
        .eoc_read       (eoc_read),
        .eoc_addr       (eoc_addr),
        .eoc_rvalid     (eoc_rvalid),
        .eoc_rhit       (eoc_rhit),
        .eoc_repoch     (eoc_repoch),
        .cfg_enable     (cfg_enable),
        .cfg_pair_enable(cfg_pair_enable),
        .cfg_age_limit  (cfg_age_limit),
        .tick           (tick),
        .epoch          (epoch),
        .now            (now),
        .buf_full       (buf_full),
        .wr_valid       (wr_valid),
        .wr_hit         (wr_hit),
        .wr_birth       (wr_birth),
        .ev_read        (ev_read),
        .ev_empty       (ev_empty),
        .ev_disabled    (ev_disabled),
        .ev_masked      (ev_masked),
        .ev_old_epoch   (ev_old_epoch),
        .ev_late        (ev_late),
        .ev_overflow    (ev_overflow),
        .busy           (rd_busy)
    );

    // ------------------------------------------------------------------------
    // Trigger history and decision ring
    // ------------------------------------------------------------------------
    ahs_cdb_trigger u_trigger (
        .clk                (clk),
        .rst_n              (block_rst_n),
        .trigger            (trigger),
        .cfg_enable         (cfg_enable),
        .cfg_mode           (cfg_mode),
        .cfg_latency        (cfg_latency),
        .cfg_window         (cfg_window),
        .cfg_decide_age     (cfg_decide_age),
        .settings_clear     (settings_clear),
        .ts_reset_event     (ts_reset_event),
        .tick               (tick),
        .look_ts            (look_ts),
        .look_bit           (look_bit),
        .ev_trigger         (ev_trigger),
        .ev_trigger_disabled(ev_trigger_disabled)
    );

    // ------------------------------------------------------------------------
    // Hit buffer
    // ------------------------------------------------------------------------
    ahs_cdb_buffer #(
        .DEPTH(DEPTH)
    ) u_buffer (
        .clk           (clk),
        .rst_n         (block_rst_n),
        .wr_valid      (wr_valid),
        .wr_hit        (wr_hit),
        .wr_birth      (wr_birth),
        .buf_full      (buf_full),
        .now           (now),
        .cfg_mode      (cfg_mode),
        .cfg_decide_age(cfg_decide_age),
        .cfg_age_limit (cfg_age_limit),
        .ts_reset_event(ts_reset_event),
        .look_ts       (look_ts),
        .look_bit      (look_bit),
        .of_valid      (of_valid),
        .of_hit        (of_hit),
        .of_room       (of_room),
        .level         (buf_level),
        .empty         (buf_empty),
        .ev_discard    (ev_discard),
        .ev_expired    (ev_expired),
        .ev_flush      (ev_flush),
        .flush_count   (flush_count)
    );

    // ------------------------------------------------------------------------
    // Framer
    // ------------------------------------------------------------------------
    ahs_cdb_framer u_framer (
        .clk            (clk),
        .rst_n          (block_rst_n),
        .of_valid       (of_valid),
        .of_hit         (of_hit),
        .of_room        (of_room),
        .cfg_frame_max  (cfg_frame_max),
        .cfg_idle_frame (cfg_idle_frame),
        .epoch          (epoch),
        .ts_reset_event (ts_reset_event),
        .link_data      (link_data),
        .link_k         (link_k),
        .ev_sent        (ev_sent),
        .ev_frame       (ev_frame),
        .ev_out_flush   (ev_out_flush),
        .out_flush_count(out_flush_count),
        .empty          (out_empty)
    );

    // ------------------------------------------------------------------------
    // Registers and counters
    // ------------------------------------------------------------------------
    ahs_cdb_regs #(
        .PAIRS(PAIRS),
        .DEPTH(DEPTH)
    ) u_regs (
        .clk                (clk),
        .rst_n              (block_rst_n),
        .apb_psel           (apb_psel),
        .apb_penable        (apb_penable),
        .apb_pwrite         (apb_pwrite),
        .apb_paddr          (apb_paddr),
        .apb_pwdata         (apb_pwdata),
        .apb_pstrb          (apb_pstrb),
        .apb_pprot          (apb_pprot),
        .apb_prdata         (apb_prdata),
        .apb_pready         (apb_pready),
        .apb_pslverr        (apb_pslverr),
        .cfg_enable         (cfg_enable),
        .cfg_mode           (cfg_mode),
        .cfg_latency        (cfg_latency),
        .cfg_window         (cfg_window),
        .cfg_decide_age     (cfg_decide_age),
        .cfg_age_limit      (cfg_age_limit),
        .cfg_frame_max      (cfg_frame_max),
        .cfg_idle_frame     (cfg_idle_frame),
        .cfg_pair_enable    (cfg_pair_enable),
        .settings_clear     (settings_clear),
        .buf_level          (buf_level),
        .buf_empty          (buf_empty),
        .out_empty          (out_empty),
        .rd_busy            (rd_busy),
        .rd_wr_valid        (wr_valid),
        .ev_read            (ev_read),
        .ev_empty           (ev_empty),
        .ev_disabled        (ev_disabled),
        .ev_masked          (ev_masked),
        .ev_old_epoch       (ev_old_epoch),
        .ev_late            (ev_late),
        .ev_overflow        (ev_overflow),
        .ev_discard         (ev_discard),
        .ev_expired         (ev_expired),
        .ev_flush           (ev_flush),
        .flush_count        (flush_count),
        .ev_out_flush       (ev_out_flush),
        .out_flush_count    (out_flush_count),
        .ev_sent            (ev_sent),
        .ev_frame           (ev_frame),
        .ev_trigger         (ev_trigger),
        .ev_trigger_disabled(ev_trigger_disabled)
    );

endmodule
