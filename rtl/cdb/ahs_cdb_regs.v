// ============================================================================
// ahs_cdb_regs.v : hit buffer APB4 registers and counters
// ============================================================================
module ahs_cdb_regs #(
    parameter PAIRS = 128,
    parameter DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,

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
    output wire             cfg_enable,
    output wire             cfg_mode,
    output wire [      8:0] cfg_latency,
    output wire [      5:0] cfg_window,
    output wire [      9:0] cfg_decide_age,
    output wire [     10:0] cfg_age_limit,
    output wire [      4:0] cfg_frame_max,
    output wire [     15:0] cfg_idle_frame,
    output wire [PAIRS-1:0] cfg_pair_enable,
    output wire             settings_clear,

    // status
    input wire [12:0] buf_level,
    input wire        buf_empty,
    input wire        out_empty,
    input wire        rd_busy,
    input wire        rd_wr_valid,

    // counter events
    input wire        ev_read,
    input wire        ev_empty,
    input wire        ev_disabled,
    input wire        ev_masked,
    input wire        ev_old_epoch,
    input wire        ev_late,
    input wire        ev_overflow,
    input wire        ev_discard,
    input wire [ 1:0] ev_expired,
    input wire        ev_flush,
    input wire [12:0] flush_count,
    input wire        ev_out_flush,
    input wire [ 5:0] out_flush_count,
    input wire        ev_sent,
    input wire        ev_frame,
    input wire        ev_trigger,
    input wire        ev_trigger_disabled
);

    `include "ahs_cdb_defs.vh"

    // ------------------------------------------------------------------------
    // Build constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam REG_W      = 32;
    localparam INC_W      = 14;
    localparam EVENTS     = AHS_CDB_COUNTERS - 1;
    localparam LEVEL_W    = AHS_CDB_LEVEL_W;
    localparam LAT_W      = AHS_CDB_LATENCY_W;
    localparam WIN_W      = AHS_CDB_WINDOW_W;
    localparam AGE_W      = AHS_CDB_AGE_W;
    localparam DECIDE_W   = AHS_CDB_DECIDE_W;
    localparam FMAX_W     = AHS_CDB_FRAME_MAX_W;
    localparam IDLE_W     = AHS_CDB_IDLE_FRAME_W;
    localparam PAIR_WORDS = AHS_CDB_PAIR_WORDS;
    localparam PAIRS_ALL  = AHS_CDB_PAIRS_MAX;
    localparam integer PAIRS_I = PAIRS;
    localparam integer DEPTH_I = DEPTH;
    localparam [7:0]            BUILD_PAIRS  = PAIRS_I[7:0];
    localparam [15:0]           BUILD_DEPTH  = DEPTH_I[15:0];
    localparam [REG_W-1:0]      LAT_MIN      = AHS_CDB_LATENCY_MIN;
    localparam [REG_W-1:0]      LAT_MAX      = AHS_CDB_LATENCY_MAX;
    localparam [REG_W-1:0]      WIN_MIN      = AHS_CDB_WINDOW_MIN;
    localparam [REG_W-1:0]      WIN_MAX      = AHS_CDB_WINDOW_MAX;
    localparam [REG_W-1:0]      AGE_MAX      = AHS_CDB_AGE_MAX;
    localparam [REG_W-1:0]      FMAX_MIN     = AHS_CDB_FRAME_MAX_MIN;
    localparam [REG_W-1:0]      FMAX_MAX     = AHS_CDB_FRAME_MAX_MAX;
    localparam [LAT_W-1:0]      LAT_RESET    = AHS_CDB_LATENCY_RESET;
    localparam [WIN_W-1:0]      WIN_RESET    = AHS_CDB_WINDOW_RESET;
    localparam [AGE_W-1:0]      AGE_RESET    = AHS_CDB_AGE_RESET;
    localparam [FMAX_W-1:0]     FMAX_RESET   = AHS_CDB_FRAME_MAX_RESET;
    localparam [IDLE_W-1:0]     IDLE_RESET   = AHS_CDB_IDLE_FRAME_RESET;
    localparam [DECIDE_W-1:0]   DECIDE_RESET = AHS_CDB_LATENCY_RESET + AHS_CDB_WINDOW_RESET - 1;
    localparam [5:0]            COUNT_FIRST  = AHS_CDB_REG_COUNT[7:2];
    localparam [5:0]            COUNT_LAST   = AHS_CDB_REG_COUNT[7:2] + AHS_CDB_COUNTERS - 1;
    localparam [5:0]            PAIR_FIRST   = AHS_CDB_REG_PAIR_ENABLE[7:2];
    localparam [5:0]            PAIR_LAST    = AHS_CDB_REG_PAIR_ENABLE[7:2] + AHS_CDB_PAIR_WORDS - 1;
    localparam [5:0]            GLOBAL_LAST  = AHS_CDB_REG_IDLE_FRAME[7:2];
    // verilog_format: on
    localparam [REG_W-1:0] BUILD_VALUE = {8'd0, BUILD_DEPTH, BUILD_PAIRS};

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
    wire status_idle;

    assign status_idle = buf_empty && (buf_level == {LEVEL_W{1'b0}}) && out_empty && !rd_busy &&
        !rd_wr_valid;

    // ------------------------------------------------------------------------
    // Address decode
    // ------------------------------------------------------------------------
    wire [5:0] decode_word;
    wire       decode_global;
    wire       decode_pairs;
    wire       decode_counter;
    wire       decode_mapped;

    assign decode_word = apb_paddr[7:2];
    assign decode_global = (apb_paddr[11:8] == 4'd0) && (decode_word <= GLOBAL_LAST);
    assign decode_pairs   = (apb_paddr[11:8] == 4'd0) && (decode_word >= PAIR_FIRST) &&
        (decode_word <= PAIR_LAST);
    assign decode_counter = (apb_paddr[11:8] == 4'd0) && (decode_word >= COUNT_FIRST) &&
        (decode_word <= COUNT_LAST);
    assign decode_mapped = decode_global || decode_pairs || decode_counter;

    // ------------------------------------------------------------------------
    // Settings registers
    // ------------------------------------------------------------------------
    reg                  enable_q;
    reg                  mode_q;
    reg  [    LAT_W-1:0] latency_q;
    reg  [    WIN_W-1:0] window_q;
    reg  [    AGE_W-1:0] age_limit_q;
    reg  [   FMAX_W-1:0] frame_max_q;
    reg  [   IDLE_W-1:0] idle_frame_q;
    reg  [    PAIRS-1:0] pair_enable_q;
    reg  [ DECIDE_W-1:0] decide_age_q;
    reg                  settings_clear_q;
    wire [PAIRS_ALL-1:0] pair_enable_all;

    assign pair_enable_all = {{(PAIRS_ALL - PAIRS) {1'b0}}, pair_enable_q};

    // ------------------------------------------------------------------------
    // Write rules
    // ------------------------------------------------------------------------
    // The rules are checked on the port in the setup cycle. Writes of the
    // timing settings need ENABLE clear and the block idle, and nothing can
    // leave that state before the access cycle ends.
    wire [REG_W-1:0] strobe_bits;
    wire [REG_W-1:0] write_bits;
    wire [REG_W-1:0] ctrl_port;
    wire [REG_W-1:0] latency_port;
    wire [REG_W-1:0] window_port;
    wire [REG_W-1:0] age_port;
    wire [REG_W-1:0] frame_max_port;
    wire [REG_W-1:0] sum_now;
    wire [REG_W-1:0] sum_latency;
    wire [REG_W-1:0] sum_window;
    wire             settings_open;
    wire             ctrl_ok;
    wire             latency_ok;
    wire             window_ok;
    wire             age_ok;
    wire             frame_max_ok;
    reg              rule_ok;

    assign strobe_bits = {
        {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
    };
    assign write_bits = apb_pwdata & strobe_bits;
    assign ctrl_port = ({30'd0, mode_q, enable_q} & ~strobe_bits) | write_bits;
    assign latency_port = ({{(REG_W - LAT_W) {1'b0}}, latency_q} & ~strobe_bits) | write_bits;
    assign window_port = ({{(REG_W - WIN_W) {1'b0}}, window_q} & ~strobe_bits) | write_bits;
    assign age_port = ({{(REG_W - AGE_W) {1'b0}}, age_limit_q} & ~strobe_bits) | write_bits;
    assign frame_max_port = ({{(REG_W - FMAX_W) {1'b0}}, frame_max_q} & ~strobe_bits) | write_bits;

    assign sum_now = {{(REG_W - LAT_W) {1'b0}}, latency_q} + {{(REG_W - WIN_W) {1'b0}}, window_q};
    assign sum_latency = latency_port + {{(REG_W - WIN_W) {1'b0}}, window_q};
    assign sum_window = {{(REG_W - LAT_W) {1'b0}}, latency_q} + window_port;

    assign settings_open = !enable_q && status_idle;
    assign ctrl_ok = (ctrl_port[AHS_CDB_CTRL_MODE] == mode_q) || settings_open;
    assign latency_ok     = settings_open && (latency_port >= LAT_MIN) && (latency_port <= LAT_MAX) &&
        (sum_latency <= {{(REG_W - AGE_W) {1'b0}}, age_limit_q});
    assign window_ok      = settings_open && (window_port >= WIN_MIN) && (window_port <= WIN_MAX) &&
        (sum_window <= {{(REG_W - AGE_W) {1'b0}}, age_limit_q});
    assign age_ok = settings_open && (age_port <= AGE_MAX) && (sum_now <= age_port);
    assign frame_max_ok = (frame_max_port >= FMAX_MIN) && (frame_max_port <= FMAX_MAX);

    always @(*) begin
        rule_ok = 1'b1;
        if (apb_pwrite && decode_global) begin
            case ({
                apb_paddr[11:2], 2'b00
            })
                AHS_CDB_REG_CTRL:      rule_ok = ctrl_ok;
                AHS_CDB_REG_LATENCY:   rule_ok = latency_ok;
                AHS_CDB_REG_WINDOW:    rule_ok = window_ok;
                AHS_CDB_REG_AGE_LIMIT: rule_ok = age_ok;
                AHS_CDB_REG_FRAME_MAX: rule_ok = frame_max_ok;
                default:               rule_ok = 1'b1;
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // APB transfer sequencing
    // ------------------------------------------------------------------------
    wire [     11:2] access_addr;
    wire             access_write;
    wire             access_ok;
    wire             reg_write;
    reg  [REG_W-1:0] read_value;
    wire             decode_ok;
    wire             remote_start;
    wire [      1:0] apb_state;

    assign decode_ok = decode_mapped && rule_ok;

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
    // Settings update
    // ------------------------------------------------------------------------
    // The merged values are taken again in the access cycle, where the port
    // still holds the data and strobes of the setup cycle.
    wire [ 11:0] write_addr;
    wire [  1:0] pair_word;
    wire [127:0] pair_port_all;
    wire         clear_on_write;

    assign write_addr = {access_addr, 2'b00};
    assign pair_word  = access_addr[3:2];

    genvar word;
    generate
        for (word = 0; word < PAIR_WORDS; word = word + 1) begin : g_pair_word
            assign pair_port_all[word*REG_W+:REG_W] = (pair_word == word) ?
                ((pair_enable_all[word*REG_W+:REG_W] & ~strobe_bits) | write_bits) :
                pair_enable_all[word*REG_W+:REG_W];
        end
    endgenerate

    assign clear_on_write = reg_write && ((write_addr == AHS_CDB_REG_LATENCY) ||
        (write_addr == AHS_CDB_REG_WINDOW) ||
        ((write_addr == AHS_CDB_REG_CTRL) && (ctrl_port[AHS_CDB_CTRL_MODE] != mode_q)));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            enable_q      <= 1'b0;
            mode_q        <= AHS_CDB_MODE_TRIGGERED;
            latency_q     <= LAT_RESET;
            window_q      <= WIN_RESET;
            age_limit_q   <= AGE_RESET;
            frame_max_q   <= FMAX_RESET;
            idle_frame_q  <= IDLE_RESET;
            pair_enable_q <= {PAIRS{1'b1}};
        end else if (reg_write) begin
            case (write_addr)
                AHS_CDB_REG_CTRL: begin
                    enable_q <= ctrl_port[AHS_CDB_CTRL_ENABLE];
                    mode_q   <= ctrl_port[AHS_CDB_CTRL_MODE];
                end
                AHS_CDB_REG_LATENCY: latency_q <= latency_port[LAT_W-1:0];
                AHS_CDB_REG_WINDOW: window_q <= window_port[WIN_W-1:0];
                AHS_CDB_REG_AGE_LIMIT: age_limit_q <= age_port[AGE_W-1:0];
                AHS_CDB_REG_FRAME_MAX: frame_max_q <= frame_max_port[FMAX_W-1:0];
                AHS_CDB_REG_IDLE_FRAME:
                idle_frame_q <= (idle_frame_q & ~strobe_bits[IDLE_W-1:0]) | write_bits[IDLE_W-1:0];
                default: begin
                    if (write_addr[11:4] == AHS_CDB_REG_PAIR_ENABLE[11:4]) begin
                        pair_enable_q <= pair_port_all[PAIRS-1:0];
                    end
                end
            endcase
        end
    end

    // Derived decision age and the ring clear, one clock behind the write
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            decide_age_q     <= DECIDE_RESET;
            settings_clear_q <= 1'b0;
        end else begin
            decide_age_q     <= {1'b0, latency_q} + {{(DECIDE_W - WIN_W) {1'b0}}, window_q} - 1'b1;
            settings_clear_q <= clear_on_write;
        end
    end

    assign cfg_enable      = enable_q;
    assign cfg_mode        = mode_q;
    assign cfg_latency     = latency_q;
    assign cfg_window      = window_q;
    assign cfg_decide_age  = decide_age_q;
    assign cfg_age_limit   = age_limit_q;
    assign cfg_frame_max   = frame_max_q;
    assign cfg_idle_frame  = idle_frame_q;
    assign cfg_pair_enable = pair_enable_q;
    assign settings_clear  = settings_clear_q;

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    // Events are registered first, so an event is counted at the end of the
    // clock after it, and a clear drops only what was counted by then.
    reg  [EVENTS*INC_W-1:0] increment_q;
    reg  [EVENTS*REG_W-1:0] count_q;
    reg  [     LEVEL_W-1:0] peak_q;
    wire [EVENTS*INC_W-1:0] increment;
    wire [       INC_W-1:0] flushed_sum;
    wire [      EVENTS-1:0] clear;

    assign flushed_sum = (ev_flush ? {1'b0, flush_count} : {INC_W{1'b0}}) +
        (ev_out_flush ? {{(INC_W - 6) {1'b0}}, out_flush_count} : {INC_W{1'b0}});

    assign increment = {
        {{(INC_W - 1) {1'b0}}, ev_frame},
        {{(INC_W - 1) {1'b0}}, ev_trigger_disabled},
        {{(INC_W - 1) {1'b0}}, ev_trigger},
        {{(INC_W - 1) {1'b0}}, ev_empty},
        {{(INC_W - 2) {1'b0}}, ev_expired},
        flushed_sum,
        {{(INC_W - 1) {1'b0}}, ev_overflow},
        {{(INC_W - 1) {1'b0}}, ev_old_epoch},
        {{(INC_W - 1) {1'b0}}, ev_late},
        {{(INC_W - 1) {1'b0}}, ev_masked},
        {{(INC_W - 1) {1'b0}}, ev_disabled},
        {{(INC_W - 1) {1'b0}}, ev_discard},
        {{(INC_W - 1) {1'b0}}, ev_sent},
        {{(INC_W - 1) {1'b0}}, ev_read}
    };

    genvar index;
    generate
        for (index = 0; index < EVENTS; index = index + 1) begin : g_counter
            assign clear[index] = reg_write && (access_addr[7:2] == COUNT_FIRST + index) &&
                (access_addr[11:8] == 4'd0);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    increment_q[index*INC_W+:INC_W] <= {INC_W{1'b0}};
                    count_q[index*REG_W+:REG_W]     <= {REG_W{1'b0}};
                end else begin
                    increment_q[index*INC_W+:INC_W] <= increment[index*INC_W+:INC_W];
                    if (clear[index]) begin
                        count_q[index*REG_W+:REG_W] <= {REG_W{1'b0}};
                    end else begin
                        count_q[index*REG_W+:REG_W] <= add_saturate(
                            count_q[index*REG_W+:REG_W], increment_q[index*INC_W+:INC_W]);
                    end
                end
            end
        end
    endgenerate

    // Peak buffer level
    wire peak_write;

    assign peak_write = reg_write && (access_addr[7:2] == COUNT_LAST) && (access_addr[11:8] == 4'd0);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            peak_q <= {LEVEL_W{1'b0}};
        end else if (peak_write || (buf_level > peak_q)) begin
            peak_q <= buf_level;
        end
    end

    // ------------------------------------------------------------------------
    // Read multiplexer
    // ------------------------------------------------------------------------
    wire    [REG_W-1:0] status_value;
    wire    [      5:0] read_word;
    reg     [REG_W-1:0] count_value;
    integer             counter;
    wire    [      1:0] pair_offset;

    assign status_value = {
        3'd0, buf_level, 14'd0, status_idle, enable_q
    };
    assign read_word    = access_addr[7:2];
    assign pair_offset  = read_word[1:0] - PAIR_FIRST[1:0];

    always @(*) begin
        count_value = {REG_W{1'b0}};
        for (counter = 0; counter < EVENTS; counter = counter + 1) begin
            if (read_word == COUNT_FIRST + counter[5:0]) begin
                count_value = count_q[counter*REG_W+:REG_W];
            end
        end
    end

    always @(*) begin
        read_value = {REG_W{1'b0}};
        if (read_word == COUNT_LAST) begin
            read_value = {{(REG_W - LEVEL_W) {1'b0}}, peak_q};
        end else if ((read_word >= COUNT_FIRST) && (read_word < COUNT_LAST)) begin
            read_value = count_value;
        end else if ((read_word >= PAIR_FIRST) && (read_word <= PAIR_LAST)) begin
            read_value = pair_enable_all[pair_offset*REG_W+:REG_W];
        end else begin
            case ({
                access_addr[7:2], 2'b00
            })
                AHS_CDB_REG_ID[7:0]: read_value = AHS_CDB_ID_VALUE;
                AHS_CDB_REG_BUILD[7:0]: read_value = BUILD_VALUE;
                AHS_CDB_REG_CTRL[7:0]: read_value = {30'd0, mode_q, enable_q};
                AHS_CDB_REG_STATUS[7:0]: read_value = status_value;
                AHS_CDB_REG_LATENCY[7:0]: read_value = {{(REG_W - LAT_W) {1'b0}}, latency_q};
                AHS_CDB_REG_WINDOW[7:0]: read_value = {{(REG_W - WIN_W) {1'b0}}, window_q};
                AHS_CDB_REG_AGE_LIMIT[7:0]: read_value = {{(REG_W - AGE_W) {1'b0}}, age_limit_q};
                AHS_CDB_REG_FRAME_MAX[7:0]: read_value = {{(REG_W - FMAX_W) {1'b0}}, frame_max_q};
                AHS_CDB_REG_IDLE_FRAME[7:0]: read_value = {{(REG_W - IDLE_W) {1'b0}}, idle_frame_q};
                default: read_value = {REG_W{1'b0}};
            endcase
        end
    end

    // Port and sequencer signals with no use here
    wire unused_inputs = ^{apb_pprot, apb_paddr[1:0], ctrl_port[REG_W-1:2], pair_port_all};
    wire unused_access = ^{access_write, access_ok, remote_start, apb_state};

endmodule
