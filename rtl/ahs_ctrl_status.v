// ============================================================================
// ahs_ctrl_status.v : APB4 registers, statistics and bridge
// ============================================================================
module ahs_ctrl_status #(
    parameter LINKS   = 12,
    parameter BANKS   = 4,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input wire clk,
    input wire rst_n,
    input wire xing_hold,
    input wire xing_clear,
    input wire link_in_reset,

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

    // sort-domain configuration
    output wire [          9:0] cfg_lateness,
    output wire [          6:0] cfg_quota,
    output wire [LINKS*272-1:0] cfg_mask,
    output wire [ LINKS*16-1:0] cfg_col_range,
    output wire [ LINKS*16-1:0] cfg_row_range,

    // sort-domain status
    input wire        running,
    input wire        time_valid,
    input wire        barrier_busy,
    input wire        flushing,
    input wire [29:0] close_seq,
    input wire [29:0] read_seq,
    input wire [ 7:0] epoch,

    // sort-domain statistics events
    input wire [LINKS-1:0] ev_masked,
    input wire [LINKS-1:0] ev_range,
    input wire [LINKS-1:0] ev_late_ext,
    input wire [LINKS-1:0] ev_late_rtr,
    input wire [LINKS-1:0] ev_early,
    input wire [LINKS-1:0] ev_quota,
    input wire [LINKS-1:0] ev_overflow,
    input wire [LINKS-1:0] ev_stored,

    // bridge to the link domain (request held stable until acknowledged)
    output wire        br_req_toggle,
    output wire        br_write,
    output wire [11:0] br_addr,
    output wire [31:0] br_wdata,
    output wire [ 3:0] br_strb,
    input  wire        br_ack_toggle,
    input  wire [31:0] br_rdata,
    input  wire        br_err
);

    // The shared includes hold more names than this unit uses.
    /* verilator lint_off UNUSEDPARAM */
    `include "ahs_defs.vh"
    `include "ahs_regs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // ------------------------------------------------------------------------
    // Build constants
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam REG_W         = 32;
    localparam RANGE_W       = 16;
    localparam MASK_LINK_W   = AHS_MASK_ENTRIES * AHS_MASK_W;
    localparam CAUSES        = 7;
    localparam LINK_INDEX_W  = 4;
    localparam ENTRY_INDEX_W = 4;
    localparam QUOTA_W       = 7;
    localparam FILL_W        = 10;
    localparam FIELD_W       = AHS_MASK_W;
    localparam INC_W         = 2;
    localparam STAT_LOW_W    = 8;
    localparam STAT_HIGH_W   = REG_W - STAT_LOW_W;
    // verilog_format: on

    // 4 x BUCKETS - 36 is negative below 16 buckets; the limit is then 0.
    // verilog_format: off
    localparam integer RING_TICKS   = 4 * BUCKETS;
    localparam integer RING_MARGIN  = 2 * AHS_MARGIN + 4;
    localparam integer RING_LIMIT   = (RING_TICKS > RING_MARGIN) ? RING_TICKS - RING_MARGIN : 0;
    localparam integer LATE_LIMIT_I = (RING_LIMIT < AHS_LATE_MAX) ? RING_LIMIT : AHS_LATE_MAX;
    localparam integer LINKS_I      = LINKS;
    localparam integer SLOTS_I      = SLOTS;
    localparam integer SLOTS_HALF   = SLOTS / 2;
    localparam integer BANKS_LOG2   = $clog2(BANKS);
    localparam integer BUCKETS_LOG2 = $clog2(BUCKETS);
    localparam integer SLOTS_LOG2   = $clog2(SLOTS);

    localparam [AHS_LATE_W-1:0] LATE_LIMIT    = LATE_LIMIT_I[AHS_LATE_W-1:0];
    localparam [QUOTA_W-1:0]    QUOTA_MAX     = SLOTS_I[QUOTA_W-1:0];
    localparam [QUOTA_W-1:0]    QUOTA_RESET   = SLOTS_HALF[QUOTA_W-1:0];
    localparam [QUOTA_W-1:0]    QUOTA_MIN     = 1;
    localparam [LINK_INDEX_W:0] LINK_COUNT    = LINKS_I[LINK_INDEX_W:0];
    localparam [4:0]            BUILD_LINKS   = LINKS_I[4:0];
    localparam [1:0]            BUILD_BANKS   = BANKS_LOG2[1:0];
    localparam [3:0]            BUILD_BUCKETS = BUCKETS_LOG2[3:0];
    localparam [3:0]            BUILD_SLOTS   = SLOTS_LOG2[3:0];
    // verilog_format: on

    localparam [REG_W-1:0] BUILD_VALUE = {
        4'd0, BUILD_SLOTS, 4'd0, BUILD_BUCKETS, 6'd0, BUILD_BANKS, 3'd0, BUILD_LINKS
    };

    localparam [RANGE_W-1:0] RANGE_RESET = 16'hFF00;

    // counter slot within a link, in statistics index order from MASKED
    // verilog_format: off
    localparam SLOT_MASKED   = 0;
    localparam SLOT_RANGE    = 1;
    localparam SLOT_LATE     = 2;
    localparam SLOT_EARLY    = 3;
    localparam SLOT_QUOTA    = 4;
    localparam SLOT_OVERFLOW = 5;
    localparam SLOT_STORED   = 6;
    // verilog_format: on

    // ------------------------------------------------------------------------
    // Address decode
    // ------------------------------------------------------------------------
    // Computed on the port address when a transfer starts and registered, so
    // the read multiplexer and the write enables start from flops.
    wire [LINK_INDEX_W-1:0] decode_table_link;
    wire [LINK_INDEX_W-1:0] decode_range_link;
    wire [  AHS_STAT_W-1:0] decode_cause;
    wire                    decode_table_valid;
    wire                    decode_range_valid;
    wire                    decode_global;
    wire                    decode_link_block;
    wire                    decode_range;
    wire                    decode_mask;
    wire                    decode_stat;
    wire                    decode_stat_sort;
    wire                    decode_bridge;
    wire                    decode_mapped;

    assign decode_table_link = apb_paddr[9:6];
    assign decode_range_link = apb_paddr[6:3];
    assign decode_cause = apb_paddr[5:2];
    assign decode_table_valid = ({1'b0, decode_table_link} < LINK_COUNT);
    assign decode_range_valid = ({1'b0, decode_range_link} < LINK_COUNT) && (apb_paddr[8:7] == 2'b00);
    assign decode_global = (apb_paddr[11:8] == 4'h0) && (apb_paddr[7:2] <= AHS_REG_STAT_CLR_S[7:2]);
    assign decode_link_block = (apb_paddr[11:8] == AHS_REG_LINK_ENABLE[11:8]);
    assign decode_range = (apb_paddr[11:9] == AHS_REG_RANGE_BASE[11:9]) && decode_range_valid;
    assign decode_mask = (apb_paddr[11:10] == AHS_REG_MASK_BASE[11:10]) && decode_table_valid;
    assign decode_stat = (apb_paddr[11:10] == AHS_REG_STAT_BASE[11:10]) && decode_table_valid;
    assign decode_stat_sort = decode_stat && (decode_cause >= AHS_STAT_MASKED);
    assign decode_bridge = decode_link_block || (decode_stat && !decode_stat_sort);
    assign decode_mapped = decode_global || decode_range || decode_mask || decode_stat_sort;

    // ------------------------------------------------------------------------
    // APB transfer sequencing
    // ------------------------------------------------------------------------
    // Sort-domain registers answer locally and link-domain registers through
    // the bridge, which is refused while the link domain is in reset.
    wire [     11:2] access_word;
    wire [     11:0] access_addr;
    wire             access_write;
    wire             access_mapped;
    wire             reg_write;
    wire [      1:0] apb_state;
    reg  [REG_W-1:0] read_value;
    reg              br_req_q;
    reg              br_write_q;
    reg  [     11:0] br_addr_q;
    reg  [REG_W-1:0] br_wdata_q;
    reg  [      3:0] br_strb_q;
    reg  [REG_W-1:0] br_rdata_q;
    reg              br_err_q;
    wire             br_ack_sync;
    wire             br_idle;
    wire             link_blocked;
    wire             br_launch;

    assign br_idle = (br_ack_sync == br_req_q);
    assign link_blocked = link_in_reset || xing_hold;
    assign access_addr = {access_word, 2'b00};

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
        .decode_ok    (decode_mapped),
        .decode_remote(decode_bridge),
        .remote_free  (!link_blocked && br_idle),
        .access_addr  (access_word),
        .access_write (access_write),
        .access_ok    (access_mapped),
        .reg_write    (reg_write),
        .read_value   (read_value),
        .remote_start (br_launch),
        .remote_end   (link_blocked || br_idle),
        .remote_error (link_blocked || br_err_q),
        .remote_rdata (br_rdata_q),
        .state        (apb_state)
    );

    // ------------------------------------------------------------------------
    // Bridge request
    // ------------------------------------------------------------------------
    // The request toggle, its fields and the acknowledge synchronizer are
    // crossing state. They are cleared only by xing_clear, while the link
    // side is held, because an asynchronous reset here could reach the link
    // side while it samples them.
    always @(posedge clk) begin
        if (xing_clear) begin
            br_req_q <= 1'b0;
        end else if (br_launch) begin
            br_req_q <= !br_req_q;
        end
    end

    always @(posedge clk) begin
        if (xing_clear) begin
            br_write_q <= 1'b0;
            br_addr_q  <= 12'd0;
            br_wdata_q <= {REG_W{1'b0}};
            br_strb_q  <= 4'd0;
        end else if (br_launch) begin
            br_write_q <= apb_pwrite;
            br_addr_q  <= apb_paddr;
            br_wdata_q <= apb_pwdata;
            br_strb_q  <= apb_pstrb;
        end
    end

    // The answer is sampled every cycle straight from the link-side flops,
    // with no logic in between, so the crossing path is flop to flop. It is
    // used only once the synchronized acknowledge has arrived, two sort
    // clocks after the answer settled.
    always @(posedge clk) begin
        br_rdata_q <= br_rdata;
        br_err_q   <= br_err;
    end

    ahs_sync_bit #(
        .WIDTH(1)
    ) u_ack_sync (
        .clk  (clk),
        .rst_n(1'b1),
        .clear(xing_clear),
        .d    (br_ack_toggle),
        .q    (br_ack_sync)
    );

    assign br_req_toggle = br_req_q;
    assign br_write      = br_write_q;
    assign br_addr       = br_addr_q;
    assign br_wdata      = br_wdata_q;
    assign br_strb       = br_strb_q;

    // ------------------------------------------------------------------------
    // Global registers
    // ------------------------------------------------------------------------
    reg  [AHS_LATE_W-1:0] lateness_q;
    reg  [   QUOTA_W-1:0] quota_q;
    reg  [    FILL_W-1:0] ring_fill_q;
    reg  [     LINKS-1:0] stat_clear_q;
    wire [   FIELD_W-1:0] strobe_bits;
    wire [   FIELD_W-1:0] write_bits;
    wire [AHS_LATE_W-1:0] write_lateness;
    wire [   QUOTA_W-1:0] write_quota;
    wire                  sel_lateness;
    wire                  sel_quota;
    wire                  sel_clear;

    // Byte lanes. No writable field reaches byte 3.
    assign strobe_bits = {apb_pstrb[2], {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};
    assign write_bits = apb_pwdata[FIELD_W-1:0] & strobe_bits;

    assign sel_lateness = reg_write && (access_addr == AHS_REG_LATENESS);
    assign sel_quota = reg_write && (access_addr == AHS_REG_QUOTA);
    assign sel_clear = reg_write && (access_addr == AHS_REG_STAT_CLR_S);
    assign write_lateness = (lateness_q & ~strobe_bits[AHS_LATE_W-1:0]) | write_bits[AHS_LATE_W-1:0];
    assign write_quota = (quota_q & ~strobe_bits[QUOTA_W-1:0]) | write_bits[QUOTA_W-1:0];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lateness_q <= LATE_LIMIT;
        end else if (sel_lateness) begin
            if (write_lateness > LATE_LIMIT) begin
                lateness_q <= LATE_LIMIT;
            end else begin
                lateness_q <= write_lateness;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            quota_q <= QUOTA_RESET;
        end else if (sel_quota) begin
            if (write_quota < QUOTA_MIN) begin
                quota_q <= QUOTA_MIN;
            end else if (write_quota > QUOTA_MAX) begin
                quota_q <= QUOTA_MAX;
            end else begin
                quota_q <= write_quota;
            end
        end
    end

    // Statistics clears are registered to keep the port off the counter
    // inputs; they act one cycle after the write.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            stat_clear_q <= {LINKS{1'b0}};
        end else begin
            stat_clear_q <= sel_clear ? write_bits[LINKS-1:0] : {LINKS{1'b0}};
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ring_fill_q <= {FILL_W{1'b0}};
        end else begin
            ring_fill_q <= close_seq[FILL_W-1:0] - read_seq[FILL_W-1:0];
        end
    end

    assign cfg_lateness = lateness_q;
    assign cfg_quota    = quota_q;

    // ------------------------------------------------------------------------
    // Per-link ranges and hot-pixel masks
    // ------------------------------------------------------------------------
    reg  [    LINKS*RANGE_W-1:0] col_range_q;
    reg  [    LINKS*RANGE_W-1:0] row_range_q;
    reg  [LINKS*MASK_LINK_W-1:0] mask_q;
    wire                         sel_range;
    wire                         sel_mask;

    assign sel_range = reg_write && (access_addr[11:9] == AHS_REG_RANGE_BASE[11:9]);
    assign sel_mask  = reg_write && (access_addr[11:10] == AHS_REG_MASK_BASE[11:10]);

    genvar link;
    genvar entry;
    generate
        for (link = 0; link < LINKS; link = link + 1) begin : g_table
            wire [RANGE_W-1:0] col_merged = (col_range_q[link*RANGE_W+:RANGE_W] &
                ~strobe_bits[RANGE_W-1:0]) | write_bits[RANGE_W-1:0];
            wire [RANGE_W-1:0] row_merged = (row_range_q[link*RANGE_W+:RANGE_W] &
                ~strobe_bits[RANGE_W-1:0]) | write_bits[RANGE_W-1:0];
            wire sel_link_range = sel_range && (access_addr[6:3] == link);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    col_range_q[link*RANGE_W+:RANGE_W] <= RANGE_RESET;
                    row_range_q[link*RANGE_W+:RANGE_W] <= RANGE_RESET;
                end else if (sel_link_range) begin
                    if (access_addr[2]) begin
                        row_range_q[link*RANGE_W+:RANGE_W] <= row_merged;
                    end else begin
                        col_range_q[link*RANGE_W+:RANGE_W] <= col_merged;
                    end
                end
            end

            for (entry = 0; entry < AHS_MASK_ENTRIES; entry = entry + 1) begin : g_entry
                localparam BASE = link * MASK_LINK_W + entry * AHS_MASK_W;
                wire [AHS_MASK_W-1:0] mask_merged = (mask_q[BASE+:AHS_MASK_W] & ~strobe_bits) | write_bits;

                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        mask_q[BASE+:AHS_MASK_W] <= {AHS_MASK_W{1'b0}};
                    end else if (sel_mask && (access_addr[9:2] == link * AHS_MASK_ENTRIES + entry)) begin
                        mask_q[BASE+:AHS_MASK_W] <= mask_merged;
                    end
                end
            end
        end
    endgenerate

    assign cfg_col_range = col_range_q;
    assign cfg_row_range = row_range_q;
    assign cfg_mask      = mask_q;

    // ------------------------------------------------------------------------
    // Sort-domain statistics
    // ------------------------------------------------------------------------
    // Events are registered once before the counters. Late has two sources,
    // so its increment can be 2. A clear restarts a counter at the
    // increment of the same cycle.
    //
    // Each counter is split after bit 7, because one 32-bit add from the
    // event flops missed the sort clock. An event passes only the low adder,
    // and its carry selects the upper bits plus one, which are computed from
    // the counter flops alone.
    reg [             LINKS-1:0] ev_masked_q;
    reg [             LINKS-1:0] ev_range_q;
    reg [             LINKS-1:0] ev_late_ext_q;
    reg [             LINKS-1:0] ev_late_rtr_q;
    reg [             LINKS-1:0] ev_early_q;
    reg [             LINKS-1:0] ev_quota_q;
    reg [             LINKS-1:0] ev_overflow_q;
    reg [             LINKS-1:0] ev_stored_q;
    reg [LINKS*CAUSES*REG_W-1:0] stat_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_masked_q   <= {LINKS{1'b0}};
            ev_range_q    <= {LINKS{1'b0}};
            ev_late_ext_q <= {LINKS{1'b0}};
            ev_late_rtr_q <= {LINKS{1'b0}};
            ev_early_q    <= {LINKS{1'b0}};
            ev_quota_q    <= {LINKS{1'b0}};
            ev_overflow_q <= {LINKS{1'b0}};
            ev_stored_q   <= {LINKS{1'b0}};
        end else begin
            ev_masked_q   <= ev_masked;
            ev_range_q    <= ev_range;
            ev_late_ext_q <= ev_late_ext;
            ev_late_rtr_q <= ev_late_rtr;
            ev_early_q    <= ev_early;
            ev_quota_q    <= ev_quota;
            ev_overflow_q <= ev_overflow;
            ev_stored_q   <= ev_stored;
        end
    end

    genvar cause;
    generate
        for (link = 0; link < LINKS; link = link + 1) begin : g_stat_link
            wire [CAUSES*INC_W-1:0] increment;

            assign increment[SLOT_MASKED*2+:2] = {1'b0, ev_masked_q[link]};
            assign increment[SLOT_RANGE*2+:2] = {1'b0, ev_range_q[link]};
            assign increment[SLOT_LATE*2+:2] = {1'b0, ev_late_ext_q[link]} + {1'b0, ev_late_rtr_q[link]};
            assign increment[SLOT_EARLY*2+:2] = {1'b0, ev_early_q[link]};
            assign increment[SLOT_QUOTA*2+:2] = {1'b0, ev_quota_q[link]};
            assign increment[SLOT_OVERFLOW*2+:2] = {1'b0, ev_overflow_q[link]};
            assign increment[SLOT_STORED*2+:2] = {1'b0, ev_stored_q[link]};

            for (cause = 0; cause < CAUSES; cause = cause + 1) begin : g_cause
                localparam BASE = (link * CAUSES + cause) * REG_W;
                localparam HIGH_BASE = BASE + STAT_LOW_W;

                wire [      INC_W-1:0] stat_increment;
                wire [   STAT_LOW_W:0] stat_low_sum;
                wire [STAT_HIGH_W-1:0] stat_high;
                wire [STAT_HIGH_W-1:0] stat_high_next;
                wire                   stat_carry;
                wire                   stat_overflow;

                assign stat_increment = increment[cause*INC_W+:INC_W];
                assign stat_low_sum = {1'b0, stat_q[BASE+:STAT_LOW_W]} +
                    {{(STAT_LOW_W - INC_W + 1) {1'b0}}, stat_increment};
                assign stat_high = stat_q[HIGH_BASE+:STAT_HIGH_W];
                assign stat_high_next = stat_high + 1'b1;
                assign stat_carry = stat_low_sum[STAT_LOW_W];
                assign stat_overflow = stat_carry && (&stat_high);

                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        stat_q[BASE+:REG_W] <= {REG_W{1'b0}};
                    end else if (stat_clear_q[link]) begin
                        stat_q[BASE+:REG_W] <= {{(REG_W - INC_W) {1'b0}}, stat_increment};
                    end else if (stat_overflow) begin
                        stat_q[BASE+:REG_W] <= {REG_W{1'b1}};
                    end else begin
                        stat_q[BASE+:STAT_LOW_W] <= stat_low_sum[STAT_LOW_W-1:0];
                        if (stat_carry) begin
                            stat_q[HIGH_BASE+:STAT_HIGH_W] <= stat_high_next;
                        end
                    end
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Read multiplexer
    // ------------------------------------------------------------------------
    reg     [REG_W-1:0] global_value;
    reg     [REG_W-1:0] range_value;
    reg     [REG_W-1:0] mask_value;
    reg     [REG_W-1:0] stat_value;

    integer             i;
    integer             j;

    always @(*) begin
        global_value = {REG_W{1'b0}};
        case (access_addr)
            AHS_REG_ID:        global_value = AHS_ID_VALUE;
            AHS_REG_BUILD:     global_value = BUILD_VALUE;
            // Bit 3 also covers the crossing hold that follows a sort reset,
            // so it is set exactly while link-domain accesses are refused.
            AHS_REG_STATUS: begin
                global_value[AHS_STATUS_RUNNING]    = running;
                global_value[AHS_STATUS_TIME_VALID] = time_valid;
                global_value[AHS_STATUS_BARRIER]    = barrier_busy;
                global_value[AHS_STATUS_LINK_RESET] = link_blocked;
                global_value[AHS_STATUS_FLUSHING]   = flushing;
            end
            AHS_REG_LATENESS:  global_value[AHS_LATE_W-1:0] = lateness_q;
            AHS_REG_QUOTA:     global_value[QUOTA_W-1:0] = quota_q;
            AHS_REG_CLOSE_SEQ: global_value[AHS_SEQ_W-1:0] = close_seq;
            AHS_REG_READ_SEQ:  global_value[AHS_SEQ_W-1:0] = read_seq;
            AHS_REG_RING_FILL: global_value[FILL_W-1:0] = ring_fill_q;
            AHS_REG_EPOCH:     global_value[AHS_EPOCH_W-1:0] = epoch;
            default:           global_value = {REG_W{1'b0}};
        endcase
    end

    always @(*) begin
        range_value = {REG_W{1'b0}};
        for (i = 0; i < LINKS; i = i + 1) begin
            if (access_addr[6:3] == i[LINK_INDEX_W-1:0]) begin
                range_value[RANGE_W-1:0] = access_addr[2] ? row_range_q[i*RANGE_W+:RANGE_W] :
                    col_range_q[i*RANGE_W+:RANGE_W];
            end
        end
    end

    always @(*) begin
        mask_value = {REG_W{1'b0}};
        for (i = 0; i < LINKS * AHS_MASK_ENTRIES; i = i + 1) begin
            if (access_addr[9:2] == i[LINK_INDEX_W+ENTRY_INDEX_W-1:0]) begin
                mask_value[AHS_MASK_W-1:0] = mask_q[i*AHS_MASK_W+:AHS_MASK_W];
            end
        end
    end

    always @(*) begin
        stat_value = {REG_W{1'b0}};
        for (i = 0; i < LINKS; i = i + 1) begin
            for (j = 0; j < CAUSES; j = j + 1) begin
                if ((access_addr[9:6] == i[LINK_INDEX_W-1:0]) && (access_addr[5:2] == AHS_STAT_MASKED + j[AHS_STAT_W-1:0])) begin
                    stat_value = stat_q[(i*CAUSES+j)*REG_W+:REG_W];
                end
            end
        end
    end

    always @(*) begin
        if (access_addr[11:10] == AHS_REG_STAT_BASE[11:10]) begin
            read_value = stat_value;
        end else if (access_addr[11:10] == AHS_REG_MASK_BASE[11:10]) begin
            read_value = mask_value;
        end else if (access_addr[11:9] == AHS_REG_RANGE_BASE[11:9]) begin
            read_value = range_value;
        end else begin
            read_value = global_value;
        end
    end

    // ------------------------------------------------------------------------
    // Unused inputs
    // ------------------------------------------------------------------------
    // PPROT is ignored, PADDR[1:0] addresses bytes within a word, and no
    // writable field reaches bit 17. The sequencer's access flags are used
    // inside it, and its state only by the bound checker.
    wire unused_inputs = ^{apb_pprot, apb_paddr[1:0], apb_pwdata[REG_W-1:FIELD_W], apb_pstrb[3]};
    wire unused_access = ^{access_write, access_mapped, apb_state};

endmodule
