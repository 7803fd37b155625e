// ============================================================================
// ahs_bucket_store.v : bucket fill counters and bank SRAM
// ============================================================================
// BANK_ID only names the instance, and the shared include holds the codes of
// every unit.
/* verilator lint_off UNUSEDPARAM */
module ahs_bucket_store #(
    parameter BANK_ID = 0,
    parameter BANKS   = 4,
    parameter LANES   = 3,
    parameter BUCKETS = 256,
    parameter SLOTS   = 32
) (
    input wire clk,
    input wire rst_n,

    // ordered stream from the router
    input  wire        st_valid,
    input  wire [ 1:0] st_op,
    input  wire [29:0] st_seq,
    input  wire [26:0] st_entry,
    output wire        st_ready,

    // token results
    output wire        close_valid,
    output wire [29:0] close_seq,
    output wire        probe_valid,
    output wire        newest_valid,
    output wire [29:0] newest_seq,
    output wire        occupied,

    // read command and result
    input  wire        rd_cmd_valid,
    input  wire [29:0] rd_cmd_seq,
    output wire        rd_cmd_ready,
    output wire        rd_count_valid,
    output wire [ 6:0] rd_count,
    output wire        rd_lost,
    output wire        rd_done,

    // lane FIFO to the packer
    output wire        lane_valid,
    output wire [26:0] lane_entry,
    input  wire        lane_ready,

    output wire [LANES-1:0] ev_overflow,
    output wire [LANES-1:0] ev_stored
);

    `include "ahs_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------
    // verilog_format: off
    localparam INDEX_W     = $clog2(BUCKETS);
    localparam SLOT_W      = $clog2(SLOTS);
    localparam COUNT_W     = SLOT_W + 1;
    localparam DEPTH       = BUCKETS * SLOTS;
    localparam ADDR_W      = INDEX_W + SLOT_W;
    localparam HELD_W      = ADDR_W + 1;
    localparam BANK_SHIFT  = $clog2(BANKS);
    localparam LANE_ADDR_W = 4;
    localparam LANE_DEPTH  = 1 << LANE_ADDR_W;
    // verilog_format: on

    integer i;

    reg     alive_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alive_q <= 1'b0;
        end else begin
            alive_q <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Accept stage : fill and lost reads
    // ------------------------------------------------------------------------
    // The stream and the read command each read the counter arrays in the
    // cycle they are accepted, and the next stage corrects both reads with
    // the updates of the cycle before.
    reg  [    COUNT_W-1:0] fill_q      [0:BUCKETS-1];
    reg  [    BUCKETS-1:0] lost_q;

    wire                   st_take;
    wire                   cmd_take;
    wire [    INDEX_W-1:0] st_index;
    wire [    INDEX_W-1:0] cmd_index;

    reg                    op_valid_q;
    reg  [   AHS_OP_W-1:0] op_code_q;
    reg  [  AHS_SEQ_W-1:0] op_seq_q;
    reg  [AHS_ENTRY_W-1:0] op_entry_q;
    reg  [    COUNT_W-1:0] op_fill_q;
    reg                    op_lost_q;

    reg                    cmd_valid_q;
    reg  [    INDEX_W-1:0] cmd_index_q;
    reg  [    COUNT_W-1:0] cmd_fill_q;
    reg                    cmd_lost_q;

    assign st_take   = st_valid && st_ready;
    assign cmd_take  = rd_cmd_valid && rd_cmd_ready;
    assign st_index  = st_seq[INDEX_W-1:0];
    assign cmd_index = rd_cmd_seq[INDEX_W-1:0];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            op_valid_q  <= 1'b0;
            op_code_q   <= AHS_OP_HIT;
            op_seq_q    <= {AHS_SEQ_W{1'b0}};
            op_entry_q  <= {AHS_ENTRY_W{1'b0}};
            op_fill_q   <= {COUNT_W{1'b0}};
            op_lost_q   <= 1'b0;
            cmd_valid_q <= 1'b0;
            cmd_index_q <= {INDEX_W{1'b0}};
            cmd_fill_q  <= {COUNT_W{1'b0}};
            cmd_lost_q  <= 1'b0;
        end else begin
            op_valid_q  <= st_take;
            op_code_q   <= st_op;
            op_seq_q    <= st_seq;
            op_entry_q  <= st_entry;
            op_fill_q   <= fill_q[st_index];
            op_lost_q   <= lost_q[st_index];
            cmd_valid_q <= cmd_take;
            cmd_index_q <= cmd_index;
            cmd_fill_q  <= fill_q[cmd_index];
            cmd_lost_q  <= lost_q[cmd_index];
        end
    end

    // ------------------------------------------------------------------------
    // Fill stage
    // ------------------------------------------------------------------------
    wire [INDEX_W-1:0] op_index;
    reg                update_valid_q;
    reg  [INDEX_W-1:0] update_index_q;
    reg  [COUNT_W-1:0] update_fill_q;
    reg                update_lost_q;
    reg                clear_valid_q;
    reg  [INDEX_W-1:0] clear_index_q;
    reg  [COUNT_W-1:0] fill_seen;
    reg                lost_seen;
    reg  [COUNT_W-1:0] cmd_fill_seen;
    reg                cmd_lost_seen;
    wire               op_hit;
    wire               op_full;
    wire               op_write;
    wire               op_overflow;
    wire               op_set_lost;
    wire               op_close;
    wire               op_probe;
    wire [COUNT_W-1:0] fill_next;
    wire               lost_next;
    wire               fill_update;
    wire               same_index;
    wire [COUNT_W-1:0] count_now;
    wire               lost_now;

    assign op_index = op_seq_q[INDEX_W-1:0];

    // Forwarding of last cycle's update and clear
    always @(*) begin
        if (update_valid_q && (update_index_q == op_index)) begin
            fill_seen = update_fill_q;
            lost_seen = update_lost_q;
        end else if (clear_valid_q && (clear_index_q == op_index)) begin
            fill_seen = {COUNT_W{1'b0}};
            lost_seen = 1'b0;
        end else begin
            fill_seen = op_fill_q;
            lost_seen = op_lost_q;
        end

        if (update_valid_q && (update_index_q == cmd_index_q)) begin
            cmd_fill_seen = update_fill_q;
            cmd_lost_seen = update_lost_q;
        end else if (clear_valid_q && (clear_index_q == cmd_index_q)) begin
            cmd_fill_seen = {COUNT_W{1'b0}};
            cmd_lost_seen = 1'b0;
        end else begin
            cmd_fill_seen = cmd_fill_q;
            cmd_lost_seen = cmd_lost_q;
        end
    end

    assign op_hit      = op_valid_q && (op_code_q == AHS_OP_HIT);
    assign op_full     = fill_seen[COUNT_W-1];
    assign op_write    = op_hit && !op_full;
    assign op_overflow = op_hit && op_full;
    assign op_set_lost = op_overflow || (op_valid_q && (op_code_q == AHS_OP_LOST));
    assign op_close    = op_valid_q && (op_code_q == AHS_OP_CLOSE);
    assign op_probe    = op_valid_q && (op_code_q == AHS_OP_PROBE);
    assign fill_next   = op_write ? fill_seen + 1'b1 : fill_seen;
    assign lost_next   = lost_seen || op_set_lost;
    assign fill_update = op_write || op_set_lost;

    // A write in the cycle of the read command of its index is ordered
    // first, so the count and lost flag returned include it.
    assign same_index  = cmd_valid_q && op_valid_q && (cmd_index_q == op_index);
    assign count_now   = same_index ? fill_next : cmd_fill_seen;
    assign lost_now    = same_index ? lost_next : cmd_lost_seen;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (i = 0; i < BUCKETS; i = i + 1) begin
                fill_q[i] <= {COUNT_W{1'b0}};
            end
            lost_q <= {BUCKETS{1'b0}};
        end else begin
            for (i = 0; i < BUCKETS; i = i + 1) begin
                if (cmd_valid_q && (cmd_index_q == i[INDEX_W-1:0])) begin
                    fill_q[i] <= {COUNT_W{1'b0}};
                    lost_q[i] <= 1'b0;
                end else if (fill_update && (op_index == i[INDEX_W-1:0])) begin
                    fill_q[i] <= fill_next;
                    lost_q[i] <= lost_next;
                end
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            update_valid_q <= 1'b0;
            update_index_q <= {INDEX_W{1'b0}};
            update_fill_q  <= {COUNT_W{1'b0}};
            update_lost_q  <= 1'b0;
            clear_valid_q  <= 1'b0;
            clear_index_q  <= {INDEX_W{1'b0}};
        end else begin
            update_valid_q <= fill_update && !same_index;
            update_index_q <= op_index;
            update_fill_q  <= fill_next;
            update_lost_q  <= lost_next;
            clear_valid_q  <= cmd_valid_q;
            clear_index_q  <= cmd_index_q;
        end
    end

    // Lane of the entry's link
    wire [AHS_LINK_W-1:0] op_link;
    wire [AHS_LINK_W-1:0] op_lane;
    reg  [     LANES-1:0] op_lane_bit;

    assign op_link = op_entry_q[AHS_ENTRY_W-1-:AHS_LINK_W];
    assign op_lane = op_link >> BANK_SHIFT;

    always @(*) begin
        for (i = 0; i < LANES; i = i + 1) begin
            op_lane_bit[i] = (op_lane == i[AHS_LINK_W-1:0]);
        end
    end

    reg [LANES-1:0] ev_stored_q;
    reg [LANES-1:0] ev_overflow_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ev_stored_q   <= {LANES{1'b0}};
            ev_overflow_q <= {LANES{1'b0}};
        end else begin
            ev_stored_q   <= op_write ? op_lane_bit : {LANES{1'b0}};
            ev_overflow_q <= op_overflow ? op_lane_bit : {LANES{1'b0}};
        end
    end

    assign ev_stored   = ev_stored_q;
    assign ev_overflow = ev_overflow_q;

    // ------------------------------------------------------------------------
    // Close, probe and newest written bucket
    // ------------------------------------------------------------------------
    reg                  close_valid_q;
    reg  [AHS_SEQ_W-1:0] close_seq_q;
    reg                  probe_valid_q;
    reg                  newest_valid_q;
    reg  [AHS_SEQ_W-1:0] newest_seq_q;
    wire [AHS_SEQ_W-1:0] newest_diff;
    wire                 at_or_after;

    assign newest_diff = op_seq_q - newest_seq_q;
    assign at_or_after = !newest_diff[AHS_SEQ_W-1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            close_valid_q  <= 1'b0;
            close_seq_q    <= {AHS_SEQ_W{1'b0}};
            probe_valid_q  <= 1'b0;
            newest_valid_q <= 1'b0;
            newest_seq_q   <= {AHS_SEQ_W{1'b0}};
        end else begin
            close_valid_q <= op_close;
            close_seq_q   <= op_seq_q;
            probe_valid_q <= op_probe;

            if (op_write && (!newest_valid_q || at_or_after)) begin
                newest_valid_q <= 1'b1;
                newest_seq_q   <= op_seq_q;
            end else if (op_close && at_or_after) begin
                newest_valid_q <= 1'b0;
            end
        end
    end

    assign close_valid  = close_valid_q;
    assign close_seq    = close_seq_q;
    assign probe_valid  = probe_valid_q;
    assign newest_valid = newest_valid_q;
    assign newest_seq   = newest_seq_q;

    // ------------------------------------------------------------------------
    // Read engine
    // ------------------------------------------------------------------------
    reg                  rd_pending_q;
    reg                  rd_count_valid_q;
    reg  [  COUNT_W-1:0] rd_count_q;
    reg                  rd_lost_q;
    reg  [  INDEX_W-1:0] rd_index_q;
    reg  [  COUNT_W-1:0] rd_left_q;
    reg  [   SLOT_W-1:0] rd_slot_q;
    reg                  rd_zero_q;
    reg                  rd_turn_q;
    reg                  port_rd_q;
    reg                  port_last_q;
    reg                  rdata_valid_q;
    reg                  rdata_last_q;
    reg                  rd_done_q;
    reg  [LANE_ADDR_W:0] lane_space_q;
    wire [          6:0] rd_count_ext;
    wire                 rd_left_any;
    wire                 lane_room;
    wire                 rd_active;
    wire                 rd_go;
    wire                 read_end;
    wire                 lane_pop;

    // Reads take the SRAM cycles that the fill stage leaves free. While a
    // read is under way every other stream cycle is refused, so a bucket of
    // n hits needs at most 2n SRAM cycles under a write burst.
    assign rd_left_any = (rd_left_q != {COUNT_W{1'b0}});
    assign lane_room   = (lane_space_q != {(LANE_ADDR_W + 1) {1'b0}});
    assign rd_active   = cmd_valid_q || rd_left_any;
    assign rd_go       = rd_left_any && !op_write && lane_room;
    assign read_end    = (rdata_valid_q && rdata_last_q) || rd_zero_q;
    assign st_ready    = alive_q && !(rd_active && rd_turn_q && lane_room);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_pending_q     <= 1'b0;
            rd_count_valid_q <= 1'b0;
            rd_count_q       <= {COUNT_W{1'b0}};
            rd_lost_q        <= 1'b0;
            rd_index_q       <= {INDEX_W{1'b0}};
            rd_left_q        <= {COUNT_W{1'b0}};
            rd_slot_q        <= {SLOT_W{1'b0}};
            rd_zero_q        <= 1'b0;
            rd_turn_q        <= 1'b0;
            port_rd_q        <= 1'b0;
            port_last_q      <= 1'b0;
            rdata_valid_q    <= 1'b0;
            rdata_last_q     <= 1'b0;
            rd_done_q        <= 1'b0;
        end else begin
            // command and count
            if (cmd_take) begin
                rd_pending_q <= 1'b1;
            end else if (read_end) begin
                rd_pending_q <= 1'b0;
            end

            rd_count_valid_q <= cmd_valid_q;
            rd_zero_q        <= cmd_valid_q && (count_now == {COUNT_W{1'b0}});
            if (cmd_valid_q) begin
                rd_count_q <= count_now;
                rd_lost_q  <= lost_now;
                rd_index_q <= cmd_index_q;
                rd_left_q  <= count_now;
                rd_slot_q  <= {SLOT_W{1'b0}};
            end else if (rd_go) begin
                rd_left_q <= rd_left_q - 1'b1;
                rd_slot_q <= rd_slot_q + 1'b1;
            end

            // stream turns
            if (cmd_take) begin
                rd_turn_q <= 1'b1;
            end else if (rd_active) begin
                rd_turn_q <= !rd_turn_q;
            end

            // read data tracking
            port_rd_q     <= rd_go;
            port_last_q   <= rd_go && (rd_left_q == {{(COUNT_W - 1) {1'b0}}, 1'b1});
            rdata_valid_q <= port_rd_q;
            rdata_last_q  <= port_last_q;
            rd_done_q     <= read_end;
        end
    end

    assign rd_cmd_ready   = alive_q && !rd_pending_q;
    assign rd_count_valid = rd_count_valid_q;
    assign rd_count       = rd_count_ext;
    assign rd_lost        = rd_lost_q;
    assign rd_done        = rd_done_q;

    generate
        if (COUNT_W < 7) begin : g_count_pad
            assign rd_count_ext = {{(7 - COUNT_W) {1'b0}}, rd_count_q};
        end else begin : g_count_full
            assign rd_count_ext = rd_count_q;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Hits held
    // ------------------------------------------------------------------------
    reg [HELD_W-1:0] held_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            held_q <= {HELD_W{1'b0}};
        end else begin
            held_q <= held_q + {{(HELD_W - 1) {1'b0}}, op_write}
                             - (rd_done_q ? {{(HELD_W - COUNT_W) {1'b0}}, rd_count_q}
                                          : {HELD_W{1'b0}});
        end
    end

    assign occupied = (held_q != {HELD_W{1'b0}});

    // ------------------------------------------------------------------------
    // SRAM port
    // ------------------------------------------------------------------------
    reg                    ram_en_q;
    reg                    ram_we_q;
    reg  [     ADDR_W-1:0] ram_addr_q;
    reg  [AHS_ENTRY_W-1:0] ram_wdata_q;
    wire [AHS_ENTRY_W-1:0] ram_rdata;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ram_en_q <= 1'b0;
            ram_we_q <= 1'b0;
        end else begin
            ram_en_q <= op_write || rd_go;
            ram_we_q <= op_write;
        end
    end

    always @(posedge clk) begin
        if (op_write) begin
            ram_addr_q  <= {op_index, fill_seen[SLOT_W-1:0]};
            ram_wdata_q <= op_entry_q;
        end else if (rd_go) begin
            ram_addr_q <= {rd_index_q, rd_slot_q};
        end
    end

    ahs_sp_ram #(
        .DEPTH(DEPTH),
        .WIDTH(AHS_ENTRY_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en_q),
        .we   (ram_we_q),
        .addr (ram_addr_q),
        .wdata(ram_wdata_q),
        .rdata(ram_rdata)
    );

    // ------------------------------------------------------------------------
    // Lane FIFO
    // ------------------------------------------------------------------------
    // Space is reserved when a read is issued, so data in flight from the
    // SRAM always finds room.
    reg [AHS_ENTRY_W-1:0] lane_mem  [0:LANE_DEPTH-1];
    reg [  LANE_ADDR_W:0] lane_wr_q;
    reg [  LANE_ADDR_W:0] lane_rd_q;

    assign lane_valid = (lane_wr_q != lane_rd_q);
    assign lane_pop   = lane_valid && lane_ready;
    assign lane_entry = lane_mem[lane_rd_q[LANE_ADDR_W-1:0]];

    always @(posedge clk) begin
        if (rdata_valid_q) begin
            lane_mem[lane_wr_q[LANE_ADDR_W-1:0]] <= ram_rdata;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lane_wr_q    <= {(LANE_ADDR_W + 1) {1'b0}};
            lane_rd_q    <= {(LANE_ADDR_W + 1) {1'b0}};
            lane_space_q <= LANE_DEPTH[LANE_ADDR_W:0];
        end else begin
            if (rdata_valid_q) begin
                lane_wr_q <= lane_wr_q + 1'b1;
            end
            if (lane_pop) begin
                lane_rd_q <= lane_rd_q + 1'b1;
            end
            lane_space_q <= lane_space_q + {{LANE_ADDR_W{1'b0}}, lane_pop} - {{LANE_ADDR_W{1'b0}}, rd_go};
        end
    end

    // Upper sequence bits of a read command are not needed to address
    // the bank.
    wire unused_cmd_bits = ^rd_cmd_seq[AHS_SEQ_W-1:INDEX_W];

endmodule
