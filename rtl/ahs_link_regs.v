// ============================================================================
// ahs_link_regs.v : link-domain registers and statistics
// ============================================================================
module ahs_link_regs #(
    parameter LINKS = 12
) (
    input wire clk,
    input wire rst_n,
    input wire xing_hold,
    input wire xing_clear,

    // bridge from the sort domain
    input  wire        br_req_toggle,
    input  wire        br_write,
    // address bits 1:0 are ignored, as on the APB side
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] br_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] br_wdata,
    input  wire [ 3:0] br_strb,
    output wire        br_ack_toggle,
    output wire [31:0] br_rdata,
    output wire        br_err,

    // receiver configuration
    output wire [LINKS-1:0] cfg_enable,
    output wire [      2:0] cfg_lock_frames,
    output wire [      2:0] cfg_unlock_frames,
    output wire [      3:0] cfg_sym_run,
    output wire [LINKS-1:0] cfg_epoch_load,
    output wire [LINKS-1:0] cfg_epoch_value,

    // receiver and run status
    input wire [LINKS*2-1:0] lock_state,
    input wire [  LINKS-1:0] epoch_expect,
    input wire [  LINKS-1:0] epoch_seen,
    input wire               run_active,
    input wire               rx_run_active,
    input wire               cmd_pending,
    input wire               illegal_cmd,
    input wire [       31:0] tick,
    input wire [       31:0] offset,

    // receiver statistics events
    input wire [  LINKS-1:0] ev_frame_valid,
    input wire [LINKS*3-1:0] ev_frame_outcome,
    input wire [LINKS*5-1:0] ev_frame_hits,
    input wire [  LINKS-1:0] ev_symbol_err,
    input wire [  LINKS-1:0] ev_crc_frame,
    input wire [  LINKS-1:0] ev_jump,
    input wire [  LINKS-1:0] ev_lock_loss
);

    // The shared includes hold more names than this unit uses.
    /* verilator lint_off UNUSEDPARAM */
    `include "ahs_defs.vh"
    `include "ahs_regs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // verilog_format: off
    localparam CAUSES     = 9;
    localparam CAUSE_BITS = 4;
    localparam LINK_BITS  = 5;
    localparam STAT_W     = 32;
    localparam BLOCK_W    = CAUSES * STAT_W;
    // verilog_format: on

    // byte lanes of the written fields
    // verilog_format: off
    localparam LOCK_FRAMES_LANE   = AHS_LOCK_FRAMES_LSB / 8;
    localparam UNLOCK_FRAMES_LANE = AHS_UNLOCK_FRAMES_LSB / 8;
    localparam SYMBOL_RUN_LANE    = AHS_SYM_RUN_LSB / 8;
    localparam ILLEGAL_LANE       = AHS_RUN_ILLEGAL / 8;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Bridge request
    // ------------------------------------------------------------------------
    wire req_sync;
    reg  alive_q;
    reg  ack_q;

    // Crossing state: cleared by xing_clear only, because a local reset of
    // the synchronizer could fake a request edge.
    ahs_sync_bit #(
        .WIDTH(1)
    ) u_req_sync (
        .clk  (clk),
        .rst_n(1'b1),
        .clear(xing_clear),
        .d    (br_req_toggle),
        .q    (req_sync)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alive_q <= 1'b0;
        end else begin
            alive_q <= 1'b1;
        end
    end

    // The request fields are held by the sort side from before the toggle
    // until the acknowledge. They are captured into plain registers when
    // the synchronized request is seen, so every crossing path ends at a
    // flop, and the access is decoded and executed one cycle later.
    reg         capture_q;
    reg         capture_toggle_q;
    reg         write_q;
    reg  [11:2] addr_q;
    reg  [31:0] wdata_q;
    reg  [ 3:0] strb_q;

    wire        capture;
    wire        access;
    wire        wr_access;

    assign capture   = alive_q & ~xing_hold & ~capture_q & (req_sync ^ ack_q);
    assign access    = capture_q & ~xing_hold;
    assign wr_access = access & write_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            capture_q        <= 1'b0;
            capture_toggle_q <= 1'b0;
            write_q          <= 1'b0;
            addr_q           <= 10'd0;
            wdata_q          <= 32'd0;
            strb_q           <= 4'd0;
        end else begin
            capture_q <= capture;
            if (capture) begin
                capture_toggle_q <= req_sync;
                write_q          <= br_write;
                addr_q           <= br_addr[11:2];
                wdata_q          <= br_wdata;
                strb_q           <= br_strb;
            end
        end
    end

    wire [     11:0] word_addr;
    wire [LINKS-1:0] link_lanes;

    assign word_addr = {addr_q, 2'b00};

    genvar link;
    generate
        for (link = 0; link < LINKS; link = link + 1) begin : g_lane
            assign link_lanes[link] = strb_q[link/8];
        end
    endgenerate

    wire idle;

    assign idle = ~rx_run_active & ~cmd_pending;

    // ------------------------------------------------------------------------
    // Address decode
    // ------------------------------------------------------------------------
    wire sel_enable;
    wire sel_lock_cfg;
    wire sel_lock_state;
    wire sel_epoch_expect;
    wire sel_epoch_seen;
    wire sel_run_status;
    wire sel_tick;
    wire sel_offset;
    wire sel_stat_clr;

    assign sel_enable       = (word_addr == AHS_REG_LINK_ENABLE);
    assign sel_lock_cfg     = (word_addr == AHS_REG_LOCK_CFG);
    assign sel_lock_state   = (word_addr == AHS_REG_LOCK_STATE);
    assign sel_epoch_expect = (word_addr == AHS_REG_EPOCH_EXPECT);
    assign sel_epoch_seen   = (word_addr == AHS_REG_EPOCH_SEEN);
    assign sel_run_status   = (word_addr == AHS_REG_RUN_STATUS);
    assign sel_tick         = (word_addr == AHS_REG_TICK);
    assign sel_offset       = (word_addr == AHS_REG_OFFSET);
    assign sel_stat_clr     = (word_addr == AHS_REG_STAT_CLR_L);

    wire [ LINK_BITS-1:0] stat_link;
    wire [CAUSE_BITS-1:0] stat_cause;
    wire [          31:0] stat_link_wide;
    wire [          31:0] stat_cause_wide;
    wire                  sel_stat;

    assign stat_link       = addr_q[10:6];
    assign stat_cause      = addr_q[5:2];
    assign stat_link_wide  = {{(32 - LINK_BITS) {1'b0}}, stat_link};
    assign stat_cause_wide = {{(32 - CAUSE_BITS) {1'b0}}, stat_cause};
    assign sel_stat        = addr_q[11] & (stat_link_wide < LINKS) & (stat_cause_wide < CAUSES);

    wire mapped;

    assign mapped = sel_enable | sel_lock_cfg | sel_lock_state | sel_epoch_expect | sel_epoch_seen |
                    sel_run_status | sel_tick | sel_offset | sel_stat_clr | sel_stat;

    // ------------------------------------------------------------------------
    // Configuration registers
    // ------------------------------------------------------------------------
    reg  [LINKS-1:0] enable_q;
    reg  [      2:0] lock_frames_q;
    reg  [      2:0] unlock_frames_q;
    reg  [      3:0] symbol_run_q;
    reg              illegal_q;

    wire [     31:0] enable_word;
    wire [     31:0] lock_cfg_word;
    wire [LINKS-1:0] enable_new;

    assign enable_word   = {{(32 - LINKS) {1'b0}}, enable_q};
    assign lock_cfg_word = {20'd0, symbol_run_q, 1'b0, unlock_frames_q, 1'b0, lock_frames_q};
    assign enable_new    = (enable_q & ~link_lanes) | (wdata_q[LINKS-1:0] & link_lanes);

    // lock settings after byte lanes and clamping
    wire [2:0] lock_frames_data;
    wire [2:0] unlock_frames_data;
    wire [3:0] symbol_run_data;
    wire [2:0] lock_frames_raw;
    wire [2:0] unlock_frames_raw;
    wire [3:0] symbol_run_raw;
    wire [2:0] lock_frames_new;
    wire [2:0] unlock_frames_new;
    wire [3:0] symbol_run_new;

    // verilog_format: off
    assign lock_frames_data   = wdata_q[AHS_LOCK_FRAMES_LSB+:3];
    assign unlock_frames_data = wdata_q[AHS_UNLOCK_FRAMES_LSB+:3];
    assign symbol_run_data    = wdata_q[AHS_SYM_RUN_LSB+:4];

    assign lock_frames_raw    = strb_q[LOCK_FRAMES_LANE] ? lock_frames_data : lock_frames_q;
    assign unlock_frames_raw  = strb_q[UNLOCK_FRAMES_LANE] ? unlock_frames_data : unlock_frames_q;
    assign symbol_run_raw     = strb_q[SYMBOL_RUN_LANE] ? symbol_run_data : symbol_run_q;

    assign lock_frames_new    = (lock_frames_raw == 3'd0) ? 3'd1 :
                                (lock_frames_raw > 3'd4) ? 3'd4 : lock_frames_raw;
    assign unlock_frames_new  = (unlock_frames_raw == 3'd0) ? 3'd1 : unlock_frames_raw;
    assign symbol_run_new     = (symbol_run_raw == 4'd0) ? 4'd1 : symbol_run_raw;
    // verilog_format: on

    // ILLEGAL is write-one-to-clear, and a new illegal command in the same
    // cycle as the clear leaves it set.
    wire illegal_written;
    wire illegal_clear;

    assign illegal_written = strb_q[ILLEGAL_LANE] & wdata_q[AHS_RUN_ILLEGAL];
    assign illegal_clear   = wr_access & sel_run_status & illegal_written;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            enable_q        <= {LINKS{1'b1}};
            lock_frames_q   <= AHS_LOCK_FRAMES_RST;
            unlock_frames_q <= AHS_UNLOCK_FRAMES_RST;
            symbol_run_q    <= AHS_SYM_RUN_RST;
            illegal_q       <= 1'b0;
        end else begin
            if (wr_access && sel_enable) begin
                enable_q <= enable_new;
            end
            if (wr_access && sel_lock_cfg) begin
                lock_frames_q   <= lock_frames_new;
                unlock_frames_q <= unlock_frames_new;
                symbol_run_q    <= symbol_run_new;
            end
            if (illegal_cmd) begin
                illegal_q <= 1'b1;
            end else if (illegal_clear) begin
                illegal_q <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Configuration to the receivers, applied while idle
    // ------------------------------------------------------------------------
    reg [LINKS-1:0] cfg_enable_q;
    reg [      2:0] cfg_lock_frames_q;
    reg [      2:0] cfg_unlock_frames_q;
    reg [      3:0] cfg_symbol_run_q;
    reg [LINKS-1:0] cfg_epoch_load_q;
    reg [LINKS-1:0] cfg_epoch_value_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cfg_enable_q        <= {LINKS{1'b1}};
            cfg_lock_frames_q   <= AHS_LOCK_FRAMES_RST;
            cfg_unlock_frames_q <= AHS_UNLOCK_FRAMES_RST;
            cfg_symbol_run_q    <= AHS_SYM_RUN_RST;
            cfg_epoch_load_q    <= {LINKS{1'b0}};
            cfg_epoch_value_q   <= {LINKS{1'b0}};
        end else begin
            if (idle) begin
                cfg_enable_q        <= enable_q;
                cfg_lock_frames_q   <= lock_frames_q;
                cfg_unlock_frames_q <= unlock_frames_q;
                cfg_symbol_run_q    <= symbol_run_q;
            end

            // EPOCH_EXPECT writes during a run are dropped
            if (wr_access && sel_epoch_expect && idle) begin
                cfg_epoch_load_q  <= link_lanes;
                cfg_epoch_value_q <= wdata_q[LINKS-1:0];
            end else begin
                cfg_epoch_load_q <= {LINKS{1'b0}};
            end
        end
    end

    // ------------------------------------------------------------------------
    // Statistics counters
    // ------------------------------------------------------------------------
    wire [LINKS*BLOCK_W-1:0] stat_flat;
    wire [        LINKS-1:0] stat_clear;

    generate
        for (link = 0; link < LINKS; link = link + 1) begin : g_stat
            wire [2:0] outcome;
            wire [4:0] hits;

            assign outcome = ev_frame_outcome[link*3+:3];
            assign hits    = ev_frame_valid[link] ? ev_frame_hits[link*5+:5] : 5'd0;

            wire [4:0] add_hits_in;
            wire [4:0] add_code;
            wire [4:0] add_crc;
            wire [4:0] add_sync;
            wire [4:0] add_fifo;

            assign add_hits_in = hits;
            assign add_code    = (outcome == AHS_FRAME_CODE) ? hits : 5'd0;
            assign add_crc     = (outcome == AHS_FRAME_CRC) ? hits : 5'd0;
            assign add_sync    = (outcome == AHS_FRAME_SYNC) ? hits : 5'd0;
            assign add_fifo    = (outcome == AHS_FRAME_FIFO_OVF) ? hits : 5'd0;

            wire [CAUSES*5-1:0] increments = {
                {4'd0, ev_crc_frame[link]},
                {4'd0, ev_lock_loss[link]},
                {4'd0, ev_symbol_err[link]},
                {4'd0, ev_jump[link]},
                add_fifo,
                add_sync,
                add_crc,
                add_code,
                add_hits_in
            };

            assign stat_clear[link] = wr_access & sel_stat_clr & link_lanes[link] & wdata_q[link];

            genvar cause;
            for (cause = 0; cause < CAUSES; cause = cause + 1) begin : g_cause
                reg  [STAT_W-1:0] count_q;
                wire [STAT_W-1:0] base;
                wire [  STAT_W:0] sum;

                assign base = stat_clear[link] ? {STAT_W{1'b0}} : count_q;
                assign sum  = {1'b0, base} + {{(STAT_W - 4) {1'b0}}, increments[cause*5+:5]};

                // clear and count: the events of the clearing cycle survive
                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        count_q <= {STAT_W{1'b0}};
                    end else begin
                        count_q <= sum[STAT_W] ? {STAT_W{1'b1}} : sum[STAT_W-1:0];
                    end
                end

                assign stat_flat[(link*CAUSES+cause)*STAT_W+:STAT_W] = count_q;
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Read data
    // ------------------------------------------------------------------------
    wire [LINKS-1:0] locked_bits;

    generate
        for (link = 0; link < LINKS; link = link + 1) begin : g_locked
            assign locked_bits[link] = (lock_state[link*2+:2] == AHS_LOCK_LOCKED);
        end
    endgenerate

    // Both mux levels are padded to a power of two, so an index never reads
    // past the end and the decode above alone decides what is mapped. The
    // link level uses four index bits because LINKS is at most 16.
    // verilog_format: off
    localparam READ_LINK_BITS = 4;
    localparam LINK_SLOTS     = 1 << READ_LINK_BITS;
    localparam CAUSE_SLOTS    = 1 << CAUSE_BITS;
    // verilog_format: on

    wire [LINK_SLOTS*BLOCK_W-1:0] stat_padded;

    genvar slot;
    generate
        for (slot = 0; slot < LINK_SLOTS; slot = slot + 1) begin : g_read_slot
            if (slot < LINKS) begin : g_used
                assign stat_padded[slot*BLOCK_W+:BLOCK_W] = stat_flat[slot*BLOCK_W+:BLOCK_W];
            end else begin : g_unused
                assign stat_padded[slot*BLOCK_W+:BLOCK_W] = {BLOCK_W{1'b0}};
            end
        end
    endgenerate

    wire [READ_LINK_BITS-1:0] read_link;
    wire [       BLOCK_W-1:0] stat_block;

    assign read_link  = stat_link[READ_LINK_BITS-1:0];
    assign stat_block = stat_padded[read_link*BLOCK_W+:BLOCK_W];
    wire [CAUSE_SLOTS*STAT_W-1:0] block_padded = {
        {((CAUSE_SLOTS - CAUSES) * STAT_W) {1'b0}}, stat_block
    };
    wire [STAT_W-1:0] stat_word;

    assign stat_word = block_padded[stat_cause*STAT_W+:STAT_W];

    reg [31:0] read_value;
    always @(*) begin
        read_value = 32'd0;
        if (sel_enable) begin
            read_value = enable_word;
        end else if (sel_lock_cfg) begin
            read_value = lock_cfg_word;
        end else if (sel_lock_state) begin
            read_value[LINKS-1:0] = locked_bits;
        end else if (sel_epoch_expect) begin
            read_value[LINKS-1:0] = epoch_expect;
        end else if (sel_epoch_seen) begin
            read_value[LINKS-1:0] = epoch_seen;
        end else if (sel_run_status) begin
            read_value[AHS_RUN_ACTIVE]  = run_active;
            read_value[AHS_RUN_PENDING] = cmd_pending;
            read_value[AHS_RUN_ILLEGAL] = illegal_q;
        end else if (sel_tick) begin
            read_value = tick;
        end else if (sel_offset) begin
            read_value = offset;
        end else if (sel_stat) begin
            read_value = stat_word;
        end
    end

    // ------------------------------------------------------------------------
    // Bridge answer
    // ------------------------------------------------------------------------
    // Crossing state, no reset: cleared by xing_clear and changed only by an
    // access, so the data is stable whenever the acknowledge edge is seen.
    reg [31:0] rdata_q;
    reg        err_q;

    always @(posedge clk) begin
        if (xing_clear) begin
            ack_q   <= 1'b0;
            rdata_q <= 32'd0;
            err_q   <= 1'b0;
        end else if (access) begin
            ack_q   <= capture_toggle_q;
            rdata_q <= (write_q || !mapped) ? 32'd0 : read_value;
            err_q   <= ~mapped;
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign br_ack_toggle     = ack_q;
    assign br_rdata          = rdata_q;
    assign br_err            = err_q;

    assign cfg_enable        = cfg_enable_q;
    assign cfg_lock_frames   = cfg_lock_frames_q;
    assign cfg_unlock_frames = cfg_unlock_frames_q;
    assign cfg_sym_run       = cfg_symbol_run_q;
    assign cfg_epoch_load    = cfg_epoch_load_q;
    assign cfg_epoch_value   = cfg_epoch_value_q;

endmodule
